// Proof harness: the trigger queue hands out every entry once, in order, and refills its head promptly.
module sl_px_queue_fv
  import sl_px_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned POP_WAIT = 8,  // cycles the readout may keep a head
    localparam int unsigned AddrW = $clog2(DEPTH),
    localparam int unsigned RefillMax = 3,  // cycles without a head while entries wait
    // The entry behind DEPTH - 1 others waits for every one of them.
    localparam int unsigned HeadMax = (DEPTH - 1) * (POP_WAIT + 1 + RefillMax) + RefillMax
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       write_i,
    input logic       pop_i,
    input logic       pick_i,
    input logic [1:0] skip_i,   // skip and mem_error
    input logic [3:0] ends_i,   // start and stop
    input logic [3:0] tag_i
);

  // CONFIGURATION
  function automatic sl_px_cfg_t harness_cfg();
    sl_px_cfg_t cfg;
    cfg = SL_PX_CFG;
    cfg.queue_depth = DEPTH;
    return cfg;
  endfunction

  localparam sl_px_cfg_t Cfg = harness_cfg();

  // The queue reads only these fields, the rest of an entry is payload.
  typedef struct packed {
    logic       skip;
    logic       mem_error;
    logic [1:0] start;
    logic [1:0] stop;
    logic [3:0] tag;
  } entry_t;

  entry_t entry;
  entry_t head;
  logic [2:0] head_valid;
  logic head_loaded;
  logic [AddrW:0] stored;
  logic write;
  logic pop;

  assign entry = '{
          skip: skip_i[1],
          mem_error: skip_i[0],
          start: ends_i[3:2],
          stop: ends_i[1:0],
          tag: tag_i
      };

  // The trigger unit writes only below the count limit and never with a
  // RESYNC, and the readout pops only a valid head.
  assign write = write_i && !clear_i && stored < (AddrW + 1)'(DEPTH);
  assign pop = pop_i && head_loaded;

  /* verilator lint_off PINCONNECTEMPTY */
  /* verilator lint_off WIDTHEXPAND */
  sl_px_trig_queue #(
      .CFG    (Cfg),
      .event_t(entry_t)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       ({3{rst_ni}}),
      .clear_i      ({3{clear_i}}),
      .write_i      ({3{write}}),
      .entry_i      (entry),
      .pop_i        ({3{pop}}),
      .head_o       (head),
      .head_valid_o (head_valid),
      .head_loaded_o(head_loaded),
      .head_clean_o (),
      .next_loaded_o(),
      .next_clean_o (),
      .next_start_o (),
      .stored_o     (stored),
      .single_o     (),
      .double_o     (),
      .mismatch_o   ()
  );
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on PINCONNECTEMPTY */

  // TRACKED ENTRY
  // One entry, picked at its write, is followed by the number of entries
  // still ahead of it.
  logic tracking_q;
  logic [AddrW:0] ahead_q;
  entry_t tracked_q;
  logic at_head;
  logic leaves;
  logic write_q;
  logic [7:0] empty_wait_q;  // cycles without a head while entries wait
  logic [7:0] head_age_q;  // cycles the head has waited for its pop
  logic [7:0] tracked_wait_q;  // cycles the tracked entry has waited for the head

  assign at_head = tracking_q && ahead_q == '0;
  assign leaves  = at_head && pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      ahead_q <= '0;
      tracked_q <= '0;
      tracked_wait_q <= '0;
    end else if (clear_i) begin
      tracking_q <= 1'b0;
      tracked_wait_q <= '0;
    end else if (tracking_q) begin
      if (leaves) begin
        tracking_q <= 1'b0;
      end else if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      tracked_wait_q <= (at_head && head_loaded) ? '0 : tracked_wait_q + 1'b1;
    end else if (write && pick_i) begin
      tracking_q <= 1'b1;
      ahead_q <= stored - (AddrW + 1)'(pop);
      tracked_q <= entry;
      tracked_wait_q <= '0;
    end
  end

  // PROGRESS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      empty_wait_q <= '0;
      head_age_q <= '0;
    end else begin
      write_q <= write_i;
      empty_wait_q <= (head_loaded || stored == '0 || clear_i) ? '0 : empty_wait_q + 1'b1;
      head_age_q <= (head_loaded && !pop && !clear_i) ? head_age_q + 1'b1 : '0;
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  logic init_done = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done <= 1'b1;
    assume (rst_ni == init_done);
    // The trigger unit writes in cycles 3 and 7 of a crossing only.
    if (write_q) assume (!write_i);
    // A readout that keeps up pops the head within POP_WAIT cycles.
    if (head_age_q >= 8'(POP_WAIT)) assume (pop_i || clear_i);
    if (init_done && rst_ni) begin
      assert (stored <= (AddrW + 1)'(DEPTH));
      assert (head_valid == {3{head_loaded}});
      if (tracking_q) assert (ahead_q < stored);
      if (at_head && head_loaded) assert (head == tracked_q);
      assert (empty_wait_q <= 8'(RefillMax));
      if (tracking_q) assert (tracked_wait_q <= 8'(HeadMax));
    end
  end
`else
  a_write_apart :
  assume property (@(posedge clk_i) disable iff (!rst_ni) write_i |=> !write_i);
  a_pop_wait :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    head_age_q >= 8'(POP_WAIT) |-> pop_i || clear_i);
  a_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stored <= (AddrW + 1)'(DEPTH));
  a_valid_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid == {3{head_loaded}});
  a_tracked_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < stored);
  a_tracked_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_head && head_loaded |-> head == tracked_q);
  a_refill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !head_loaded && stored != '0 |-> ##[1:RefillMax] head_loaded || clear_i || stored == '0);
  a_refill_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_wait_q <= 8'(RefillMax));
  a_tracked_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracking_q |-> tracked_wait_q <= 8'(HeadMax));
`endif

endmodule
