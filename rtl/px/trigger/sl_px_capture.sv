// Table reads of the trigger unit: the free-pointer row and the rows of a capture.
module sl_px_capture
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type row_req_t = sl_px_row_req_t,
    parameter type row_rsp_t = sl_px_row_rsp_t,
    parameter type event_t = sl_px_event_t
) (
    input  logic                                  clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic        [          2:0]           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sl_px_tick_t [          2:0]           tick_i,
    input  sl_px_rcfg_t [          2:0]           rcfg_i,
    input  logic        [          2:0]           clear_i,    // RESYNC
    input  logic        [          2:0]           take_i,     // cycle 0: the trigger is captured
    input  sl_px_trig_t [          2:0]           trig_i,
    output row_req_t                              row_req_o,
    input  row_rsp_t                              row_rsp_i,
    output logic        [NumGroups-1:0][PtrW-1:0] idle_o,     // free value of an empty queue
    output logic                                  active_o,   // a capture runs in this crossing
    output event_t                                entry_o,    // complete in the last cycle
    output logic                                  mismatch_o
);

  localparam logic [CycleW-1:0] LastCyc = CycleW'(CFG.slot_cycles - 1);
  // Row c - L - 2 is read in cycle 0 and rows t to t + W - 1 in cycles 1 to W.
  localparam logic [CycleW-1:0] CycIdleRsp = CycleW'(TableReadLatency);
  localparam logic [CycleW-1:0] CycWindowRsp = CycleW'(TableReadLatency + 1);

  // The ranges and flags of the entry decide how many records an event
  // reads, so they are kept with the capture state until the queue encodes
  // them.
  typedef struct packed {
    logic [EventW-1:0]              number;
    logic                           no_data;
    logic [BxW-1:0]                 bx;
    logic                           lost;
    logic                           mem_error;
    logic [NumGroups-1:0][PtrW-1:0] stop;
  } load_t;

  typedef struct packed {
    logic                           active;
    logic [TsW-1:0]                 base;    // t
    logic [NumGroups-1:0][PtrW-1:0] idle;
    load_t                          load;
  } cap_t;

  typedef struct packed {
    sl_px_tick_t tick;
    sl_px_rcfg_t rcfg;
    logic        clear;
    logic        take;
    sl_px_trig_t trig;
  } cin_t;

  // The trigger's valid bit reaches the copies as take.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cap_t cap_step(input cap_t q, input cin_t in, input row_rsp_t rsp);
    /* verilator lint_on UNUSEDSIGNAL */
    cap_t d;
    logic [CycleW-1:0] index;
    logic window_rsp;
    logic clean;
    d = q;
    index = in.tick.cyc - CycWindowRsp;
    window_rsp = in.tick.running && q.active && rsp.valid && in.tick.cyc >= CycWindowRsp &&
        index < CycleW'(in.rcfg.window);
    clean = rsp.written && !rsp.double_err;

    if (in.clear) begin
      d.active = 1'b0;
      d.idle   = '0;
    end else if (in.tick.running) begin
      if (in.tick.cyc == '0) begin
        d.active = in.take;
        d.base   = in.trig.crossing;
      end
      // A double error leaves the value of the previous crossing.
      if (in.tick.cyc == CycIdleRsp && rsp.valid) begin
        if (!rsp.written) begin
          d.idle = '0;
        end else if (!rsp.double_err) begin
          d.idle = rsp.row.ends;
        end
      end
      if (in.tick.cyc == LastCyc) begin
        d.active = 1'b0;
      end
    end

    // ENTRY LOAD
    if (in.tick.running && in.tick.cyc == '0 && in.take) begin
      d.load.number = in.trig.number;
      // The window began before the start when since(k) < L, with k the
      // previous crossing.
      d.load.no_data = in.tick.since <= SinceW'(in.rcfg.latency);
      d.load.bx = SkipBx;
      d.load.lost = 1'b0;
      d.load.mem_error = 1'b0;
      d.load.stop = '0;
    end
    // A row closed after a lost count places the records wrongly, so the
    // event is emptied like one with a row lost to a double error.
    if (in.tick.running && q.active && rsp.valid && rsp.written &&
        (rsp.double_err || rsp.row.suspect) && (in.tick.cyc == CycIdleRsp || window_rsp)) begin
      d.load.mem_error = 1'b1;
    end
    if (window_rsp && clean) begin
      d.load.lost = q.load.lost || (|rsp.row.lost);
      if (index == '0) begin
        d.load.bx = rsp.row.bx;
      end
      if (index == CycleW'(in.rcfg.window) - 1'b1) begin
        d.load.stop = rsp.row.ends;
      end
    end
    return d;
  endfunction

  logic [2:0][$bits(cin_t)-1:0] cin_copies;
  cin_t cin;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cin_mismatch;  // counted where the copies are made
  logic [2:0][$bits(cap_t)-1:0] cap_copies;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0][$bits(cap_t)-1:0] cap_d;
  cap_t cap_q;

  // COPIES
  for (genvar k = 0; k < 3; k++) begin : g_step
    cin_t cin_k;

    assign cin_k = '{
            tick: tick_i[k],
            rcfg: rcfg_i[k],
            clear: clear_i[k],
            take: take_i[k],
            trig: trig_i[k]
        };
    assign cin_copies[k] = cin_k;
    assign cap_d[k] = cap_step(cap_q, cin_k, row_rsp_i);
  end

  sl_voter #(
      .WIDTH($bits(cin_t))
  ) u_cin_vote (
      .in_i      (cin_copies),
      .out_o     (cin),
      .mismatch_o(cin_mismatch)
  );

  sl_tmr_reg #(
      .WIDTH($bits(cap_t))
  ) u_cap (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (cap_d),
      .q_o       (cap_q),
      .copies_o  (cap_copies),
      .mismatch_o(mismatch_o)
  );

  // TABLE REQUESTS
  // Requests come straight from the voted crossing and capture state, so no
  // single flop can send a read to another row and move the free value.
  always_comb begin
    row_req_o = '0;
    if (cin.tick.running) begin
      if (cin.tick.cyc == '0) begin
        row_req_o.valid = 1'b1;
        row_req_o.row   = cin.tick.seq - TsW'(cin.rcfg.latency) - TsW'(2);
      end else if (cap_q.active && cin.tick.cyc <= CycleW'(cin.rcfg.window)) begin
        row_req_o.valid = 1'b1;
        row_req_o.row   = cap_q.base + TsW'(cin.tick.cyc - 1'b1);
      end
    end
  end

  // ENTRY
  // The start is the free value of this crossing, which is the end of row
  // t - 1. An event with a row lost to a double error holds no records.
  always_comb begin
    entry_o = '0;
    entry_o.number = cap_q.load.number;
    entry_o.bx = cap_q.load.bx;
    entry_o.crossing = cap_q.base;
    entry_o.no_data = cap_q.load.no_data;
    entry_o.hits_lost = cap_q.load.lost;
    entry_o.mem_error = cap_q.load.mem_error;
    entry_o.start = cap_q.idle;
    entry_o.stop = cap_q.load.mem_error ? cap_q.idle : cap_q.load.stop;
  end

  assign idle_o   = cap_q.idle;
  assign active_o = cap_q.active;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_clear_in_cycle_0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    cin.clear |-> cin.tick.running && cin.tick.cyc == '0);
  a_req_cycles :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    row_req_o.valid |-> cin.tick.cyc <= CycleW'(WindowMax));
  a_base_is_start_row :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    cin.tick.running && cin.tick.cyc == '0 && cin.take |->
      cin.trig.crossing == cin.tick.seq - TsW'(cin.rcfg.latency) - TsW'(1));
  a_rsp_expected :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    row_req_o.valid |-> ##TableReadLatency row_rsp_i.valid);
  a_window_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    cin.tick.running |-> cin.rcfg.window >= WindowW'(1) && cin.rcfg.window <= WindowW'(WindowMax));
`endif

endmodule
