// Slow control of the pixel block: I2C target, register file and counters.
module sl_px_slow_ctrl
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type reg_req_t = sl_prim_pkg::sl_reg_req_t,
    parameter type reg_rsp_t = sl_prim_pkg::sl_reg_rsp_t
) (
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the resets as their disable condition.
    input  logic        [         2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       rst_vote_ni,
    input  logic                       scl_i,
    input  logic                       sda_i,
    input  logic        [         2:0] i2c_addr_i,
    input  sl_px_evt_t                 evt_i,
    input  logic        [CounterW-1:0] discard_hits_i,     // records dropped by a RESYNC
    input  logic        [CounterW-1:0] discard_entries_i,  // queue entries dropped by a RESYNC
    input  logic                       running_i,
    input  logic                       busy_i,
    input  logic        [  LevelW-1:0] queue_level_i,
    input  logic        [     BxW-1:0] bx_i,
    input  logic        [  OrbitW-1:0] orbit_i,
    input  logic        [  EventW-1:0] event_count_i,
    input  sl_px_rcfg_t [         2:0] rcfg_i,
    input  logic                       cfg_refused_i,
    input  logic                       skip_lost_i,        // voted, for ERROR.SKIP_OVERFLOW
    input  logic                       lost_count_i,       // voted, for ERROR.RESYNC_NEEDED
    output logic                       sda_oe_o,
    output sl_px_rcfg_t                rcfg_shadow_o,
    output sl_px_evt_t                 evt_o
);

  localparam logic [3:0] I2cAddrHigh = 4'b0101;  // upper target address bits
  localparam int unsigned I2cFilterCycles = 18;  // 56.25 ns at 320 MHz
  localparam int unsigned SdaSkew = 2;  // SDA filter delay behind SCL

  logic pull;
  reg_req_t req;
  reg_rsp_t rsp;
  logic clear_counters;
  logic [NumCounters-1:0][CounterW-1:0] count;
  logic [3:0] mismatch;
  logic counting;  // mismatches counted, two cycles after the release
  logic tmr_evt_q;
  logic sda_oe_q;

  // I2C PORT
  sl_i2c_port #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .STABLE   (I2cFilterCycles),
      .SDA_SKEW (SdaSkew),
      .ADDR_HIGH(I2cAddrHigh)
  ) u_i2c (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_vote_ni(rst_vote_ni),
      .scl_i      (scl_i),
      .sda_i      (sda_i),
      .addr_i     (i2c_addr_i),
      .req_o      (req),
      .rsp_i      (rsp),
      .pull_o     (pull),
      .mismatch_o (mismatch[0])
  );

  // REGISTER FILE
  sl_px_regfile #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regfile (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (req),
      .rsp_o           (rsp),
      .running_i       (running_i),
      .busy_i          (busy_i),
      .queue_level_i   (queue_level_i),
      .bx_i            (bx_i),
      .orbit_i         (orbit_i),
      .event_count_i   (event_count_i),
      .rcfg_i          (rcfg_i),
      .cfg_refused_i   (cfg_refused_i),
      .skip_lost_i     (skip_lost_i),
      .lost_count_i    (lost_count_i),
      .count_i         (count),
      .clear_counters_o(clear_counters),
      .rcfg_shadow_o   (rcfg_shadow_o),
      .mismatch_o      (mismatch[1])
  );

  // COUNTERS
  sl_px_counters u_counters (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .evt_i            (evt_i),
      .discard_hits_i   (discard_hits_i),
      .discard_entries_i(discard_entries_i),
      .clear_i          (clear_counters),
      .count_o          (count),
      .mismatch_o       (mismatch[2])
  );

  // RELEASE MASK
  sl_release_mask u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .counting_o(counting),
      .mismatch_o(mismatch[3])
  );

  // OUTPUT FLOPS
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      tmr_evt_q <= 1'b0;
      sda_oe_q  <= 1'b0;
    end else begin
      tmr_evt_q <= counting && |mismatch;
      sda_oe_q  <= pull;
    end
  end

  always_comb begin
    evt_o = '0;
    evt_o[EvTmrSlow] = tmr_evt_q;
  end

  assign sda_oe_o = sda_oe_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_own_bit :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    (evt_o & ~(sl_px_evt_t'(1) << EvTmrSlow)) == '0);
  a_sda_oe_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni[0]) !$isunknown(sda_oe_o));
  a_sda_quiet_in_reset :
  assert property (@(posedge clk_i) rst_ni == 3'b000 |=> !sda_oe_o);
`endif

endmodule
