// Trigger queue: entry memory, head and next stages and triplicated pointers.
module sl_px_trig_queue
  import sl_px_pkg::*;
#(
    parameter  sl_px_cfg_t  CFG     = SL_PX_CFG,
    parameter  type         event_t = sl_px_event_t,
    localparam int unsigned AddrW   = $clog2(CFG.queue_depth)
) (
    input  logic                             clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic   [          2:0]           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic   [          2:0]           clear_i,        // RESYNC
    input  logic   [          2:0]           write_i,        // store entry_i in this cycle
    input  event_t                           entry_i,
    input  logic   [          2:0]           pop_i,
    output event_t                           head_o,         // emptied on a double error
    output logic   [          2:0]           head_valid_o,
    output logic                             head_loaded_o,
    output logic                             head_clean_o,   // no double error
    output logic                             next_loaded_o,
    output logic                             next_clean_o,
    output logic   [NumGroups-1:0][PtrW-1:0] next_start_o,
    output logic   [      AddrW:0]           stored_o,       // entries written, not popped
    output logic                             single_o,
    output logic                             double_o,
    output logic                             mismatch_o
);

  localparam int unsigned Depth = CFG.queue_depth;
  localparam int unsigned EntryW = $bits(event_t);
  localparam int unsigned NumSeg = 4;
  localparam int unsigned SegW = (EntryW + NumSeg - 1) / NumSeg;
  localparam int unsigned CodeW = NumSeg * (SegW + sl_prim_pkg::sl_ecc_bits(SegW));

  typedef struct packed {
    logic [AddrW:0] wr_ptr;
    logic [AddrW:0] rd_ptr;       // slot of the head
    logic           head_loaded;
    logic           head_new;     // first cycle of a head
    logic           next_loaded;
    logic           fetch;        // memory read in the previous cycle
  } ctl_t;

  typedef struct packed {
    ctl_t             next;
    logic             write;
    logic             read;
    logic [AddrW-1:0] read_addr;
  } step_t;

  function automatic logic maj3(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  // QUEUE STEP
  // A fetched entry goes to the head stage only while both stages are empty,
  // and the head is refilled only in a cycle without a pop, so it is never
  // valid in the cycle after a pop.
  function automatic step_t queue_step(input ctl_t q, input logic clear, input logic write,
                                       input logic pop);
    step_t s;
    logic [1:0] staged;
    logic [AddrW:0] stored;
    s = '0;
    s.next = q;
    s.next.head_new = 1'b0;
    s.next.fetch = 1'b0;
    if (clear) begin
      s.next = '0;
    end else begin
      if (q.head_loaded) begin
        s.next.head_loaded = !pop;
        s.next.next_loaded = q.next_loaded || q.fetch;
      end else if (q.next_loaded) begin
        s.next.head_loaded = 1'b1;
        s.next.head_new = 1'b1;
        s.next.next_loaded = q.fetch;
      end else if (q.fetch) begin
        s.next.head_loaded = 1'b1;
        s.next.head_new = 1'b1;
      end
      if (pop) begin
        s.next.rd_ptr = q.rd_ptr + 1'b1;
      end

      if (write) begin
        s.write = 1'b1;
        s.next.wr_ptr = q.wr_ptr + 1'b1;
      end else begin
        staged = 2'(s.next.head_loaded) + 2'(s.next.next_loaded);
        stored = q.wr_ptr - s.next.rd_ptr;
        if (staged < 2'd2 && stored > (AddrW + 1)'(staged)) begin
          s.read = 1'b1;
          s.read_addr = AddrW'(s.next.rd_ptr + (AddrW + 1)'(staged));
          s.next.fetch = 1'b1;
        end
      end
    end
    return s;
  endfunction

  logic [2:0][$bits(ctl_t)-1:0] ctl_d;
  logic [2:0][$bits(ctl_t)-1:0] ctl_copies;
  ctl_t ctl_q;
  logic ctl_mismatch;
  // The voted step drives the memory, and each copy takes its next state.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t act;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CodeW-1:0] write_code;
  logic [CodeW-1:0] ram_rdata;
  logic [CodeW-1:0] head_code;
  logic [CodeW-1:0] next_code;
  logic [CodeW-1:0] head_fixed;
  logic [CodeW-1:0] next_fixed;
  event_t head;
  // Only the start pointers of the next entry are read, for the free pointer.
  /* verilator lint_off UNUSEDSIGNAL */
  event_t next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_single;
  logic head_double;
  logic next_single;
  logic next_double;
  logic to_head;
  logic promote;
  logic to_next;

  // CONTROL
  for (genvar k = 0; k < 3; k++) begin : g_step
    /* verilator lint_off UNUSEDSIGNAL */
    step_t step_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign step_k   = queue_step(ctl_q, clear_i[k], write_i[k], pop_i[k]);
    assign ctl_d[k] = step_k.next;
  end

  sl_tmr_reg #(
      .WIDTH($bits(ctl_t))
  ) u_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ctl_d),
      .q_o       (ctl_q),
      .copies_o  (ctl_copies),
      .mismatch_o(ctl_mismatch)
  );

  assign act = queue_step(ctl_q, maj3(clear_i), maj3(write_i), maj3(pop_i));

  // ENTRY MEMORY
  sl_px_entry_enc #(
      .DATA_W (EntryW),
      .NUM_SEG(NumSeg)
  ) u_write_enc (
      .data_i(entry_i),
      .code_o(write_code)
  );

  sl_px_queue_ram #(
      .WORDS(Depth),
      .WIDTH(CodeW)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (act.write || act.read),
      .we_i   (act.write),
      .addr_i (act.write ? AddrW'(ctl_q.wr_ptr) : act.read_addr),
      .wdata_i(write_code),
      .rdata_o(ram_rdata)
  );

  // STAGES
  // Both stages hold codewords. A single error found in a stage is written
  // back corrected, so an upset is counted once and cannot pile up.
  assign to_head = ctl_q.fetch && !ctl_q.head_loaded && !ctl_q.next_loaded;
  assign promote = !ctl_q.head_loaded && ctl_q.next_loaded;
  assign to_next = ctl_q.fetch && (ctl_q.head_loaded || ctl_q.next_loaded);

  always_ff @(posedge clk_i) begin
    if (to_head) begin
      head_code <= ram_rdata;
    end else if (promote) begin
      head_code <= next_code;
    end else if (ctl_q.head_loaded && head_single) begin
      head_code <= head_fixed;
    end
    if (to_next) begin
      next_code <= ram_rdata;
    end else if (ctl_q.head_loaded && ctl_q.next_loaded && next_single) begin
      next_code <= next_fixed;
    end
  end

  sl_px_entry_dec #(
      .DATA_W (EntryW),
      .NUM_SEG(NumSeg)
  ) u_head_dec (
      .code_i  (head_code),
      .data_o  (head),
      .single_o(head_single),
      .double_o(head_double)
  );

  sl_px_entry_enc #(
      .DATA_W (EntryW),
      .NUM_SEG(NumSeg)
  ) u_head_fix (
      .data_i(head),
      .code_o(head_fixed)
  );

  sl_px_entry_dec #(
      .DATA_W (EntryW),
      .NUM_SEG(NumSeg)
  ) u_next_dec (
      .code_i  (next_code),
      .data_o  (next),
      .single_o(next_single),
      .double_o(next_double)
  );

  sl_px_entry_enc #(
      .DATA_W (EntryW),
      .NUM_SEG(NumSeg)
  ) u_next_fix (
      .data_i(next),
      .code_o(next_fixed)
  );

  // HEAD
  // An entry that cannot be corrected leaves as an empty event flagged
  // MEM_ERROR, never as a run of skipped triggers.
  always_comb begin
    head_o = head;
    if (head_double) begin
      head_o.skip = 1'b0;
      head_o.mem_error = 1'b1;
      head_o.stop = head.start;
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_valid
    /* verilator lint_off UNUSEDSIGNAL */
    ctl_t ctl_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign ctl_k = ctl_t'(ctl_copies[k]);
    assign head_valid_o[k] = ctl_k.head_loaded;
  end

  assign head_loaded_o = ctl_q.head_loaded;
  assign head_clean_o = !head_double;
  assign next_loaded_o = ctl_q.next_loaded;
  assign next_clean_o = !next_double;
  assign next_start_o = next.start;
  assign stored_o = ctl_q.wr_ptr - ctl_q.rd_ptr;
  assign single_o = (ctl_q.head_loaded && head_single) ||
      (ctl_q.head_loaded && ctl_q.next_loaded && next_single);
  assign double_o = ctl_q.head_new && head_double;
  assign mismatch_o = ctl_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** AddrW)
    else $error("sl_px_trig_queue: the queue depth must be a power of two");
  end

  a_pop_needs_head :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) maj3(
      pop_i
  ) |-> ctl_q.head_loaded);
  a_no_head_after_pop :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) maj3(
      pop_i
  ) |=> !ctl_q.head_loaded);
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) maj3(
      write_i
  ) |-> stored_o < (AddrW + 1)'(Depth));
  a_stages_within_queue :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    (AddrW + 1)'(ctl_q.head_loaded) + (AddrW + 1)'(ctl_q.next_loaded) +
        (AddrW + 1)'(ctl_q.fetch) <= stored_o);
  a_head_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    ctl_q.head_loaded |-> !$isunknown(
      head_code
  ));
`endif

endmodule
