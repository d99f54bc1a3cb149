// Readout sequencer: event start, record requests, trailers and pops, triplicated.
module sl_px_read_seq
  import sl_px_pkg::*;
#(
    parameter  sl_px_cfg_t  CFG          = SL_PX_CFG,
    parameter  type         event_t      = sl_px_event_t,
    parameter  type         mem_rd_req_t = sl_px_mem_rd_req_t,
    localparam int unsigned FillW        = $clog2(CFG.out_fifo_depth + 1)
) (
    input  logic                              clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic        [           2:0]      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sl_px_tick_t [           2:0]      tick_i,
    input  sl_px_rcfg_t [           2:0]      rcfg_i,
    input  sl_px_cmd_t  [           2:0]      cmd_i,
    // The readout's words take the event number, label and flags.
    /* verilator lint_off UNUSEDSIGNAL */
    input  event_t                            head_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [           2:0]      head_valid_i,
    input  logic        [     FillW-1:0]      level_i,       // output FIFO words
    input  logic                              rsp_double_i,  // the record due now is lost
    output mem_rd_req_t                       mem_rd_req_o,
    output logic        [           2:0]      pop_o,
    output logic        [           2:0][1:0] write_o,       // FIFO words in this cycle
    output logic                              start_o,       // header now
    output logic                              hit_o,         // hit word now
    output logic                              due_o,         // a response is due now
    output logic                              trailer_o,     // trailer now
    output logic                              mark_o,        // the trailer ends the entry
    output logic                              truncate_o,    // records are left unread
    output logic        [SkipCountW-1:0]      index_o,       // event of a skip entry
    output logic        [    GroupW-1:0]      req_group_o,
    output logic                              mismatch_o
);

  localparam int unsigned Depth = CFG.out_fifo_depth;
  localparam int unsigned Latency = MemReadLatency;
  localparam int unsigned Groups = CFG.num_groups;

  typedef struct packed {
    logic                  open;         // header written, trailer due
    logic                  reading;      // records left to request
    logic                  req;          // request out in this cycle
    logic [GroupW-1:0]     group;        // record of the request, or the next one
    logic [PtrW-1:0]       addr;
    logic [LimitW-1:0]     taken;        // records requested in this event
    logic [Latency-1:0]    flight;       // [0]: requested in the previous cycle
    logic [Latency-1:0]    flight_last;
    logic                  finish;       // trailer of an event without requests
    logic                  pop;
    logic [SkipCountW-1:0] index;
  } seq_t;

  typedef struct packed {
    logic              running;
    logic [CycleW-1:0] cyc;
    logic              resync;
    logic              head_valid;
    logic [LimitW-1:0] limit;
  } cin_t;

  // Values that follow from the voted state and the head, the same for every copy
  typedef struct packed {
    logic                  skip;
    logic [SkipCountW-1:0] count;
    logic                  first_found;
    logic [GroupW-1:0]     first_group;
    logic [PtrW-1:0]       first_addr;
    logic                  same_group;   // the next record is in the request's group
    // Next record after the request of this cycle, which is the head's first
    // record when the request is made in the event's first cycle
    logic                  next_found;
    logic [GroupW-1:0]     next_group;
    logic [PtrW-1:0]       next_addr;
    logic [FillW-1:0]      level;
    logic                  rsp_double;
  } view_t;

  typedef struct packed {
    seq_t       next;
    logic       start;
    logic       hit;
    logic       due;
    logic       trailer;
    logic       mark;
    logic       truncate;
    logic       first;     // the first record is requested in the start cycle
    logic [1:0] words;
  } step_t;

  function automatic logic maj3(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  // SEQUENCER STEP
  // A header takes two words of FIFO space, its own and its trailer's, and
  // each request one. The trailer of an open event therefore always fits.
  function automatic step_t seq_step(input seq_t q, input cin_t in, input view_t v);
    step_t s;
    int unsigned owed;
    int unsigned space;
    logic reads;
    logic request;
    logic more;
    logic last;
    logic [LimitW-1:0] taken;
    s = '0;
    s.next = q;
    owed = 32'(q.open) + 32'(q.req) + 32'($countones(q.flight));
    space = (32'(v.level) + owed >= Depth) ? 0 : Depth - 32'(v.level) - owed;

    s.due = q.flight[Latency-1] && !in.resync;
    s.hit = s.due && !v.rsp_double;
    s.trailer = q.open && (in.resync || q.finish || (q.flight[Latency-1] &&
        q.flight_last[Latency-1]));
    s.mark = s.trailer && (q.pop || in.resync);

    if (in.resync) begin
      s.next = '0;
    end else begin
      s.next.pop = 1'b0;
      s.next.finish = 1'b0;
      s.next.req = 1'b0;
      s.next.flight = {q.flight[Latency-2:0], 1'b0};
      s.next.flight_last = {q.flight_last[Latency-2:0], 1'b0};
      if (s.trailer) begin
        s.next.open = 1'b0;
      end

      // The last response arrives in the next cycle with its trailer.
      if (q.flight[Latency-2] && q.flight_last[Latency-2]) begin
        s.next.pop = 1'b1;
      end

      // START
      // An event whose first cycle is a read slot requests its first record
      // at once, so an event boundary costs one read slot, not two.
      s.start = !q.open && in.head_valid && in.running && space >= 2;
      request = q.req;
      if (s.start) begin
        s.next.open = 1'b1;
        if (v.skip) begin
          s.next.finish = 1'b1;
          s.next.pop = 32'(q.index) + 1 >= 32'(v.count);
          s.next.index = s.next.pop ? '0 : q.index + 1'b1;
        end else begin
          reads = v.first_found && in.limit != '0;
          s.next.reading = reads;
          s.next.group = v.first_group;
          s.next.addr = v.first_addr;
          s.next.taken = '0;
          s.truncate = v.first_found && in.limit == '0;
          s.first = reads && in.cyc[0] && space >= 3;
          request = s.first;
          if (!reads) begin
            s.next.finish = 1'b1;
            s.next.pop = 1'b1;
          end
        end
      end

      // NEXT RECORD
      if (request) begin
        more = v.same_group || v.next_found;
        taken = s.next.taken + 1'b1;
        last = !more || taken == in.limit;
        s.truncate = last && more;
        s.next.reading = !last;
        s.next.taken = taken;
        s.next.flight[0] = 1'b1;
        s.next.flight_last[0] = last;
        if (v.same_group) begin
          s.next.addr = s.next.addr + 1'b1;
        end else begin
          s.next.group = v.next_group;
          s.next.addr  = v.next_addr;
        end
      end

      // REQUEST
      // Later requests go out in the odd cycles, so they are set in the even
      // ones.
      if (in.running && !in.cyc[0] && s.next.reading && space >= (s.start ? 3 : 1)) begin
        s.next.req = 1'b1;
      end
    end
    s.words = 2'(s.start) + 2'(s.hit) + 2'(s.trailer);
    return s;
  endfunction

  logic [2:0][$bits(cin_t)-1:0] cin_copies;
  cin_t cin;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cin_mismatch;  // counted where the copies are made
  /* verilator lint_on UNUSEDSIGNAL */
  view_t view;
  logic [2:0][$bits(seq_t)-1:0] seq_d;
  logic [2:0][$bits(seq_t)-1:0] seq_copies;
  seq_t seq_q;
  /* verilator lint_off UNUSEDSIGNAL */
  step_t voted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GroupW-1:0] cur_group;
  logic [PtrW-1:0] cur_addr;
  logic [Groups-1:0] after_group;
  logic first_found;
  logic [GroupW-1:0] first_group;
  logic [PtrW-1:0] first_addr;
  logic next_found;
  logic [GroupW-1:0] next_group;
  logic [PtrW-1:0] next_addr;

  // GROUP SCANS
  // Empty groups are passed over in the cycle of a request, so they cost no
  // read slot.
  sl_px_group_scan #(
      .GROUPS(Groups),
      .PTR_W (PtrW)
  ) u_first (
      .start_i(head_i.start),
      .stop_i (head_i.stop),
      .allow_i('1),
      .found_o(first_found),
      .group_o(first_group),
      .start_o(first_addr)
  );

  // The record requested in this cycle is the head's first one in an
  // event's first cycle.
  assign cur_group = seq_q.req ? seq_q.group : first_group;
  assign cur_addr = seq_q.req ? seq_q.addr : first_addr;
  assign after_group = ({Groups{1'b1}} << cur_group) << 1;

  sl_px_group_scan #(
      .GROUPS(Groups),
      .PTR_W (PtrW)
  ) u_next (
      .start_i(head_i.start),
      .stop_i (head_i.stop),
      .allow_i(after_group),
      .found_o(next_found),
      .group_o(next_group),
      .start_o(next_addr)
  );

  assign view = '{
          skip: head_i.skip,
          count: head_i.count,
          first_found: first_found,
          first_group: first_group,
          first_addr: first_addr,
          same_group: cur_addr + 1'b1 != head_i.stop[cur_group],
          next_found: next_found,
          next_group: next_group,
          next_addr: next_addr,
          level: level_i,
          rsp_double: rsp_double_i
      };

  // COPIES
  for (genvar k = 0; k < 3; k++) begin : g_step
    cin_t  cin_k;
    /* verilator lint_off UNUSEDSIGNAL */
    step_t step_k;
    seq_t  seq_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign cin_k = '{
            running: tick_i[k].running,
            cyc: tick_i[k].cyc,
            resync: cmd_i[k].resync,
            head_valid: head_valid_i[k],
            limit: rcfg_i[k].size_limit
        };
    assign cin_copies[k] = cin_k;
    assign step_k = seq_step(seq_q, cin_k, view);
    assign seq_d[k] = step_k.next;
    assign write_o[k] = step_k.words;

    // The pop of a RESYNC leaves with the RESYNC trailer, in the same cycle.
    assign seq_k = seq_t'(seq_copies[k]);
    assign pop_o[k] = seq_k.pop || (cin_k.resync && seq_k.open);
  end

  sl_voter #(
      .WIDTH($bits(cin_t))
  ) u_cin_vote (
      .in_i      (cin_copies),
      .out_o     (cin),
      .mismatch_o(cin_mismatch)
  );

  sl_tmr_reg #(
      .WIDTH($bits(seq_t))
  ) u_seq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (seq_d),
      .q_o       (seq_q),
      .copies_o  (seq_copies),
      .mismatch_o(mismatch_o)
  );

  // ACTIONS
  assign voted = seq_step(seq_q, cin, view);

  always_comb begin
    mem_rd_req_o = '0;
    mem_rd_req_o.valid = (seq_q.req || voted.first) && cin.running && !cin.resync;
    mem_rd_req_o.group = cur_group;
    mem_rd_req_o.addr = cur_addr[MemAw-1:0];
  end

  assign start_o = voted.start;
  assign hit_o = voted.hit;
  assign due_o = voted.due;
  assign trailer_o = voted.trailer;
  assign mark_o = voted.mark;
  assign truncate_o = voted.truncate;
  assign index_o = seq_q.index;
  assign req_group_o = cur_group;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_in_read_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    seq_q.req |-> cin.running && cin.cyc[0]);
  a_req_needs_open :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) seq_q.req |-> seq_q.open);
  a_start_alone :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    voted.start |-> seq_q.flight == '0 && !seq_q.req);
  a_two_words :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    !(voted.start && (voted.hit || voted.trailer)));
  a_credit :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    32'(level_i) + 32'(seq_q.open) + 32'(seq_q.req) + 32'($countones(
      seq_q.flight
  )) <= Depth);
  a_first_in_read_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    voted.first |-> cin.running && cin.cyc[0]);
  a_head_held :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) seq_q.open |-> maj3(
      head_valid_i
  ));
  a_pop_ends_entry :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) maj3(pop_o) |-> voted.trailer);
`endif

endmodule
