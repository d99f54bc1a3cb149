// Slot phase search, crossing counters and per-crossing timing history.
module sl_slot_count
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned AgeMax = (CFG.warmup > CFG.hist_depth) ? CFG.warmup : CFG.hist_depth,
    localparam int unsigned AgeW = $clog2(AgeMax + 1)
) (
    input logic clk_i,
    input logic [2:0] rst_ni,
    input logic bx_marker_i,
    input sl_cmd_e cmd_i,  // decoded in cycle 7
    input logic [BxW-1:0] orbit_len_i,  // active N
    input logic [AlignW-1:0] align_i,  // active A
    output sl_tick_t [2:0] tick_o,
    output logic [CycleW-1:0] cyc_o,
    output logic run_o,
    output logic [SeqW-1:0] seq_o,
    output logic [BxW-1:0] bx_o,
    output logic [OrbitW-1:0] orbit_o,
    output logic boundary_o,  // last cycle of a running crossing
    output logic [BxW-1:0] bx_next_o,
    output logic orbit_error_o,  // ORBIT_START off BX N-1, at a boundary
    output logic hist_we_o,
    output sl_xrec_t xrec_o,  // record of the current crossing
    output logic [AgeW-1:0] age_o,  // crossings since the first slot
    output logic [2:0][SeqW-1:0] wr_seq_o,
    output logic [2:0][CFG.hist_depth-1:0] sync_hist_o,
    output logic [2:0] link_reset_o,
    output logic [2:0] out_warm_o,
    output logic phase_error_o,
    output logic mismatch_o
);

  localparam logic [CycleW-1:0] LastCyc = CycleW'(CFG.slot_cycles - 1);
  localparam int unsigned HistDepth = CFG.hist_depth;
  // A frame read in crossing r reaches the delay line in crossing r + P - 1.
  localparam int unsigned WrDelay = CFG.pipe_depth - 1;

  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [BxW-1:0] bx;
    logic [OrbitW-1:0] orbit;
    logic orbit_err;
    sl_cmd_e cmd;
  } xing_t;

  typedef struct packed {
    logic [HistDepth-1:0] sync_hist;
    logic [WrDelay-1:0][SeqW-1:0] rd_hist;  // [0] is the previous crossing
    logic [AgeW-1:0] age;
  } past_t;

  logic [2:0][$bits(xing_t)-1:0] xing_copies;
  logic [2:0][$bits(past_t)-1:0] past_copies;
  logic run;
  logic [CycleW-1:0] cyc;
  logic [2:0] run_copies;
  logic [2:0][CycleW-1:0] cyc_copies;
  logic phase_mismatch;
  xing_t xing_q;
  xing_t xing_d;
  logic xing_mismatch;
  past_t past_q;
  past_t past_d;
  logic past_mismatch;
  logic link_reset_d;
  logic link_reset_q;
  logic link_reset_mismatch;

  logic first_slot;
  logic boundary;
  logic [BxW-1:0] bx_last;
  logic orbit_start;
  logic orbit_wrap;
  logic [BxW-1:0] bx_next;
  logic [SeqW-1:0] rd_seq;

  // SLOT PHASE
  /* verilator lint_off PINCONNECTEMPTY */
  // Only the registered run flag is used here.
  sl_slot_phase #(
      .SLOT_CYCLES(CFG.slot_cycles)
  ) u_phase (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bx_marker_i  (bx_marker_i),
      .run_o        (run),
      .run_next_o   (),
      .cyc_o        (cyc),
      .first_slot_o (first_slot),
      .boundary_o   (boundary),
      .run_copies_o (run_copies),
      .cyc_copies_o (cyc_copies),
      .phase_error_o(phase_error_o),
      .mismatch_o   (phase_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CROSSING COUNTERS
  assign bx_last = orbit_len_i - 1'b1;
  assign orbit_start = xing_q.cmd == CmdOrbitStart;
  assign orbit_wrap = orbit_start || xing_q.bx >= bx_last;
  assign bx_next = orbit_wrap ? '0 : xing_q.bx + 1'b1;

  always_comb begin
    xing_d = xing_q;
    if (!run) begin
      xing_d = '0;
    end else begin
      if (cyc == CycFcmdDecode) begin
        xing_d.cmd = cmd_i;
      end
      if (boundary) begin
        xing_d.seq = xing_q.seq + 1'b1;
        xing_d.bx = bx_next;
        xing_d.orbit_err = orbit_start && xing_q.bx != bx_last;
        if (xing_q.cmd == CmdCounterReset) begin
          xing_d.orbit = '0;
        end else if (orbit_wrap) begin
          xing_d.orbit = xing_q.orbit + 1'b1;
        end
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(xing_t))
  ) u_xing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: xing_d}),
      .q_o       (xing_q),
      .copies_o  (xing_copies),
      .mismatch_o(xing_mismatch)
  );

  // SYNC, READ AND AGE HISTORY
  assign rd_seq = xing_q.seq - SeqW'(align_i);

  always_comb begin
    past_d = past_q;
    if (!run) begin
      past_d.sync_hist = '0;
      past_d.age = '0;
      for (int unsigned i = 0; i < WrDelay; i++) begin
        past_d.rd_hist[i] = rd_seq - SeqW'(i + 1);
      end
    end else if (boundary) begin
      past_d.sync_hist  = {past_q.sync_hist[HistDepth-2:0], bx_next == bx_last};
      past_d.rd_hist[0] = rd_seq;
      for (int unsigned i = 1; i < WrDelay; i++) begin
        past_d.rd_hist[i] = past_q.rd_hist[i-1];
      end
      if (past_q.age < AgeW'(AgeMax)) begin
        past_d.age = past_q.age + 1'b1;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(past_t))
  ) u_past (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: past_d}),
      .q_o       (past_q),
      .copies_o  (past_copies),
      .mismatch_o(past_mismatch)
  );

  // LINK RESET PULSE
  // The pulse sits in the last cycle of the crossing, so the lanes are
  // already down at the aligned read in cycle 0 of the next one.
  assign link_reset_d = run && cyc == LastCyc - 1'b1 && xing_q.cmd == CmdLinkReset;

  sl_tmr_reg #(
      .WIDTH(1)
  ) u_link_reset (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: link_reset_d}),
      .q_o       (link_reset_q),
      .copies_o  (link_reset_o),
      .mismatch_o(link_reset_mismatch)
  );

  // OUTPUTS
  for (genvar k = 0; k < 3; k++) begin : g_copy
    // Only the fields that other units see per copy are read from the copies.
    /* verilator lint_off UNUSEDSIGNAL */
    xing_t xing_k;
    past_t past_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign xing_k = xing_t'(xing_copies[k]);
    assign past_k = past_t'(past_copies[k]);
    assign tick_o[k] = '{cyc: cyc_copies[k], seq: xing_k.seq, run: run_copies[k]};
    assign wr_seq_o[k] = past_k.rd_hist[WrDelay-1];
    assign sync_hist_o[k] = past_k.sync_hist;
    assign out_warm_o[k] = past_k.age < AgeW'(CFG.warmup);
  end

  assign cyc_o = cyc;
  assign run_o = run;
  assign seq_o = xing_q.seq;
  assign bx_o = xing_q.bx;
  assign orbit_o = xing_q.orbit;
  assign boundary_o = boundary;
  assign bx_next_o = bx_next;
  assign orbit_error_o = boundary && orbit_start && xing_q.bx != bx_last;
  assign age_o = past_q.age;
  assign mismatch_o = phase_mismatch || xing_mismatch || past_mismatch || link_reset_mismatch;

  // The first slot's own record is written in the marker cycle, before run
  // is registered.
  assign hist_we_o = (run || first_slot) && cyc == '0;
  assign xrec_o = '{bx: xing_q.bx, sync: xing_q.bx == bx_last, orbit_err: xing_q.orbit_err};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bx_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) xing_q.bx <= bx_last);
  a_link_reset_last :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) link_reset_q |-> cyc == LastCyc);
  a_age_limit :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) past_q.age <= AgeW'(AgeMax));
`endif

endmodule
