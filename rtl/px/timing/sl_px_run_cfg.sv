// Active run configuration, checked and taken from the shadow registers at RESYNC.
module sl_px_run_cfg
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG
) (
    input  logic              clk_i,
    input  logic        [2:0] rst_ni,
    input  logic              apply_i,    // RESYNC decoded, last cycle
    input  sl_px_rcfg_t       shadow_i,
    output sl_px_rcfg_t [2:0] rcfg_o,
    output sl_px_rcfg_t       rcfg_q_o,
    output logic              refused_o,  // cycle 0 after a refused RESYNC
    output logic              mismatch_o
);

  localparam int unsigned SumW = LatencyW + 1;

  logic [2:0][$bits(sl_px_rcfg_t)-1:0] rcfg_copies;
  sl_px_rcfg_t rcfg_q;
  sl_px_rcfg_t rcfg_d;
  logic rcfg_mismatch;
  logic refused_d;
  logic refused_mismatch;

  logic latency_ok;
  logic window_ok;
  logic drain_ok;
  logic margin_ok;
  logic busy_ok;
  logic orbit_ok;
  logic shadow_ok;

  // CHECKS
  assign latency_ok = shadow_i.latency >= LatencyW'(LatencyMin) &&
      shadow_i.latency <= LatencyW'(LatencyMax);
  assign window_ok = shadow_i.window != '0 && shadow_i.window <= WindowW'(WindowMax);
  assign drain_ok = shadow_i.drain <= DrainW'(DrainMax);
  assign margin_ok = SumW'(shadow_i.latency) >=
      SumW'(shadow_i.drain) + SumW'(shadow_i.window) + SumW'(LatencyMargin);
  assign busy_ok = shadow_i.busy_level != '0 && shadow_i.busy_level <= LevelW'(CFG.queue_depth);
  assign orbit_ok = shadow_i.orbit_len >= BxW'(OrbitMin);
  assign shadow_ok = latency_ok && window_ok && drain_ok && margin_ok && busy_ok && orbit_ok;

  // ACTIVE SET
  // The set is taken whole or not at all.
  assign rcfg_d = (apply_i && shadow_ok) ? shadow_i : rcfg_q;
  assign refused_d = apply_i && !shadow_ok;

  sl_tmr_reg #(
      .WIDTH      ($bits(sl_px_rcfg_t)),
      .RESET_VALUE(RcfgReset)
  ) u_rcfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: rcfg_d}),
      .q_o       (rcfg_q),
      .copies_o  (rcfg_copies),
      .mismatch_o(rcfg_mismatch)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Slow control takes the voted flag only.
  sl_tmr_reg #(
      .WIDTH(1)
  ) u_refused (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: refused_d}),
      .q_o       (refused_o),
      .copies_o  (),
      .mismatch_o(refused_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign rcfg_o[k] = sl_px_rcfg_t'(rcfg_copies[k]);
  end

  assign rcfg_q_o   = rcfg_q;
  assign mismatch_o = rcfg_mismatch || refused_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_active_legal :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    rcfg_q.latency >= LatencyW'(LatencyMin) && rcfg_q.latency <= LatencyW'(LatencyMax) &&
    rcfg_q.window != '0 && rcfg_q.window <= WindowW'(WindowMax) &&
    rcfg_q.drain <= DrainW'(DrainMax) && rcfg_q.busy_level != '0 &&
    rcfg_q.orbit_len >= BxW'(OrbitMin));
  a_changes_on_apply :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !apply_i |=> $stable(rcfg_q));
  a_refused_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) refused_o |=> !refused_o);
`endif

endmodule
