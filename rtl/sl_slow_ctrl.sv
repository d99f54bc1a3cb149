// Slow control: I2C target, register file, upset counters and the weight window.
module sl_slow_ctrl
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    parameter type reg_req_t = sl_reg_req_t,
    parameter type reg_rsp_t = sl_reg_rsp_t,
    parameter type wreq_t = sl_wreq_t,
    parameter type wrsp_t = sl_wrsp_t
) (
    input  logic                                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the resets as their disable condition.
    input  logic                  [              2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                      rst_vote_ni,
    input  logic                                      scl_i,
    input  logic                                      sda_i,
    input  logic                  [              2:0] i2c_addr_i,
    input  sl_evt_t                                   evt_i,
    input  sl_lane_status_t       [CFG.num_links-1:0] lane_status_i,
    input  sl_commit_e                                commit_i,
    input  logic                  [              2:0] pending_i,
    input  logic                  [              1:0] commit_err_i,
    input  logic                                      loaded_i,
    input  logic                                      set_id_i,
    input  logic                                      running_i,
    input  logic                  [          BxW-1:0] bx_i,
    input  logic                  [       OrbitW-1:0] orbit_i,
    input  sl_tcfg_t              [              2:0] tcfg_i,
    input  sl_store_sts_t                             store_sts_i,
    input  wrsp_t                                     wrsp_i,
    output logic                                      sda_oe_o,
    output sl_types#(CFG)::fcfg_t                     fcfg_o,
    output sl_tcfg_t                                  tcfg_shadow_o,
    output logic                  [              2:0] commit_req_o,
    output logic                  [CFG.num_links-1:0] lane_enable_o,
    output logic                  [CFG.num_links-1:0] lane_realign_o,
    output wreq_t                                     wreq_o,
    output sl_evt_t                                   evt_o
);

  localparam int unsigned SdaSkew = 2;  // SDA filter delay behind SCL

  logic pull;
  reg_req_t req;
  reg_rsp_t rsp;
  logic clear_counters;
  logic [NumEvents-1:0][CounterW-1:0] count;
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
  sl_regfile #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .wreq_t   (wreq_t),
      .wrsp_t   (wrsp_t)
  ) u_regfile (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_i           (req),
      .rsp_o           (rsp),
      .lane_status_i   (lane_status_i),
      .commit_i        (commit_i),
      .pending_i       (pending_i),
      .commit_err_i    (commit_err_i),
      .loaded_i        (loaded_i),
      .set_id_i        (set_id_i),
      .running_i       (running_i),
      .bx_i            (bx_i),
      .orbit_i         (orbit_i),
      .tcfg_i          (tcfg_i),
      .store_sts_i     (store_sts_i),
      .count_i         (count),
      .wrsp_i          (wrsp_i),
      .clear_counters_o(clear_counters),
      .fcfg_o          (fcfg_o),
      .tcfg_shadow_o   (tcfg_shadow_o),
      .commit_req_o    (commit_req_o),
      .lane_enable_o   (lane_enable_o),
      .lane_realign_o  (lane_realign_o),
      .wreq_o          (wreq_o),
      .mismatch_o      (mismatch[1])
  );

  // UPSET COUNTERS
  sl_counters u_counters (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .evt_i     (evt_i),
      .clear_i   (clear_counters),
      .count_o   (count),
      .mismatch_o(mismatch[2])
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

  // RELEASE MASK
  sl_release_mask u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .counting_o(counting),
      .mismatch_o(mismatch[3])
  );

  always_comb begin
    evt_o = '0;
    evt_o[EvTmrSlow] = tmr_evt_q;
  end

  assign sda_oe_o = sda_oe_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_own_bit :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    (evt_o & ~(sl_evt_t'(1) << EvTmrSlow)) == '0);
  a_sda_oe_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni[0]) !$isunknown(sda_oe_o));
  a_commit_copies :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    commit_req_o inside {3'b000, 3'b111});
`endif

endmodule
