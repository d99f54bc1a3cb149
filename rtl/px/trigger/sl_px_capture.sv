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
    input  logic                                  rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sl_px_tick_t [          2:0]           tick_i,
    input  sl_px_rcfg_t [          2:0]           rcfg_i,
    input  logic        [          2:0]           clear_i,      // RESYNC
    input  logic        [          2:0]           take_i,       // cycle 0: the trigger is captured
    input  sl_px_trig_t [          2:0]           trig_i,
    output row_req_t                              row_req_o,
    input  row_rsp_t                              row_rsp_i,
    output logic        [NumGroups-1:0][PtrW-1:0] idle_o,       // free value of an empty queue
    output logic                                  active_o,     // a capture runs in this crossing
    output event_t                                entry_o,      // complete in the last cycle
    output logic                                  mismatch_o
);

  localparam logic [CycleW-1:0] LastCyc = CycleW'(CFG.slot_cycles - 1);
  // Row c - L - 2 is read in cycle 0 and rows t to t + W - 1 in cycles 1 to W.
  localparam logic [CycleW-1:0] CycIdleRsp = CycleW'(TableReadLatency);
  localparam logic [CycleW-1:0] CycWindowRsp = CycleW'(TableReadLatency + 1);

  typedef struct packed {
    logic                           active;
    logic [TsW-1:0]                 base;    // t
    logic [NumGroups-1:0][PtrW-1:0] idle;
  } cap_t;

  typedef struct packed {
    sl_px_tick_t tick;
    sl_px_rcfg_t rcfg;
    logic        clear;
    logic        take;
    sl_px_trig_t trig;
  } cin_t;

  // Payload of the entry, kept in one copy
  typedef struct packed {
    logic [EventW-1:0]              number;
    logic                           no_data;
    logic [BxW-1:0]                 bx;
    logic                           lost;
    logic                           mem_error;
    logic [NumGroups-1:0][PtrW-1:0] stop;
  } load_t;

  // The window, the trigger's number and its valid bit reach the copies as take.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cap_t cap_step(input cap_t q, input cin_t in, input row_rsp_t rsp);
    /* verilator lint_on UNUSEDSIGNAL */
    cap_t d;
    d = q;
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
  logic [CycleW-1:0] window_index;
  logic window_rsp;
  load_t load_q;
  load_t load_d;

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

  // CAPTURED ROWS
  assign window_index = cin.tick.cyc - CycWindowRsp;
  assign window_rsp = cin.tick.running && cap_q.active && row_rsp_i.valid &&
      cin.tick.cyc >= CycWindowRsp && window_index < CycleW'(cin.rcfg.window);

  always_comb begin
    load_d = load_q;
    if (cin.tick.running && cin.tick.cyc == '0 && cin.take) begin
      load_d.number = cin.trig.number;
      // The window began before the start when since(k) < L, with k the
      // previous crossing.
      load_d.no_data = cin.tick.since <= SinceW'(cin.rcfg.latency);
      load_d.bx = SkipBx;
      load_d.lost = 1'b0;
      load_d.mem_error = 1'b0;
      load_d.stop = '0;
    end
    if (cin.tick.running && cap_q.active && row_rsp_i.valid && row_rsp_i.written &&
        row_rsp_i.double_err && (cin.tick.cyc == CycIdleRsp || window_rsp)) begin
      load_d.mem_error = 1'b1;
    end
    if (window_rsp && row_rsp_i.written && !row_rsp_i.double_err) begin
      load_d.lost = load_q.lost || (|row_rsp_i.row.lost);
      if (window_index == '0) begin
        load_d.bx = row_rsp_i.row.bx;
      end
      if (window_index == CycleW'(cin.rcfg.window) - 1'b1) begin
        load_d.stop = row_rsp_i.row.ends;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      load_q <= '0;
    end else begin
      load_q <= load_d;
    end
  end

  // ENTRY
  // The start is the free value of this crossing, which is the end of row
  // t - 1. An event with a row lost to a double error holds no records.
  always_comb begin
    entry_o = '0;
    entry_o.number = load_q.number;
    entry_o.bx = load_q.bx;
    entry_o.crossing = cap_q.base;
    entry_o.no_data = load_q.no_data;
    entry_o.hits_lost = load_q.lost;
    entry_o.mem_error = load_q.mem_error;
    entry_o.start = cap_q.idle;
    entry_o.stop = load_q.mem_error ? cap_q.idle : load_q.stop;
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
