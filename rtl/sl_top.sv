// Shoreline-AE autoencoder block, from input links to output frames.
module sl_top
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                                    clk,
    /* verilator lint_off SYNCASYNCNET */
    // The reset is also the disable condition of the assertions.
    input  logic                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    bx_marker,
    input  logic [    CFG.num_links-1:0][LinkW-1:0] link_data,
    input  logic [    CFG.num_links-1:0]            link_valid,
    input  logic [                  7:0]            fcmd,
    output logic [CFG.num_out_links-1:0][LinkW-1:0] out_data,
    output logic                                    out_strobe,
    input  logic                                    scl_i,
    input  logic                                    sda_i,
    output logic                                    sda_oe,
    input  logic [                  2:0]            i2c_addr
);

  // RESETS
  // The synchronized resets are also the disable condition of the assertions.
  /* verilator lint_off SYNCASYNCNET */
  logic [2:0] rst_sync_n;
  /* verilator lint_on SYNCASYNCNET */
  logic rst_vote_n;  // majority of rst_sync_n, for flops kept in one copy

  sl_rst_gen u_rst_gen (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_no     (rst_sync_n),
      .rst_vote_no(rst_vote_n)
  );

  // PAYLOAD TYPES
  typedef sl_types#(CFG)::aligned_t aligned_t;
  typedef sl_types#(CFG)::feat_t feat_t;
  typedef sl_types#(CFG)::acc_t acc_t;
  typedef sl_types#(CFG)::fcfg_t fcfg_t;
  typedef sl_types#(CFG)::wbus_t wbus_t;
  typedef sl_types#(CFG)::repair_t repair_t;

  // INTER-UNIT SIGNALS
  sl_tick_t [2:0] tick;
  sl_tcfg_t [2:0] tcfg;
  sl_tcfg_t tcfg_shadow;
  fcfg_t fcfg;
  logic [2:0][SeqW-1:0] rd_seq;
  logic [2:0][SeqW-1:0] wr_seq;
  logic [2:0][SeqW-1:0] out_seq;
  sl_xrec_t rd_xrec;
  sl_xrec_t out_xrec;
  logic [2:0][CFG.hist_depth-1:0] sync_hist;
  logic [2:0] link_reset;
  sl_slot_e [2:0] slot;
  logic [2:0] cfg_switch;
  logic [2:0] out_warm;
  logic [2:0] commit_req;
  logic [2:0] pending;
  sl_commit_e commit_state;
  logic [1:0] commit_err;
  logic loaded;
  logic set_id;
  logic running;
  logic [2:0] pointuse_done;
  logic [BxW-1:0] bx;
  logic [OrbitW-1:0] orbit;
  sl_store_cmd_t store_cmd;
  sl_store_sts_t store_sts;
  aligned_t aligned;
  feat_t features;
  acc_t acc;
  wbus_t wbus;
  repair_t repair;
  sl_wreq_t wreq;
  sl_wrsp_t wrsp;
  sl_lane_status_t [CFG.num_links-1:0] lane_status;
  logic [CFG.num_links-1:0] lane_enable;
  logic [CFG.num_links-1:0] lane_realign;
  sl_evt_t evt_timing;
  sl_evt_t evt_align;
  sl_evt_t evt_norm;
  sl_evt_t evt_mac;
  sl_evt_t evt_store;
  sl_evt_t evt_frame;
  sl_evt_t evt_slow;
  sl_evt_t evt_all;

  assign evt_all = evt_timing | evt_align | evt_norm | evt_mac | evt_store | evt_frame | evt_slow;

  // TIMING
  sl_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .fcmd_i         (fcmd),
      .bx_marker_i    (bx_marker),
      .tcfg_shadow_i  (tcfg_shadow),
      .commit_req_i   (commit_req),
      .store_sts_i    (store_sts),
      .pointuse_done_i(pointuse_done),
      .tick_o         (tick),
      .tcfg_o         (tcfg),
      .rd_seq_o       (rd_seq),
      .rd_xrec_o      (rd_xrec),
      .sync_hist_o    (sync_hist),
      .link_reset_o   (link_reset),
      .slot_o         (slot),
      .cfg_switch_o   (cfg_switch),
      .wr_seq_o       (wr_seq),
      .out_seq_o      (out_seq),
      .out_xrec_o     (out_xrec),
      .out_warm_o     (out_warm),
      .store_cmd_o    (store_cmd),
      .commit_o       (commit_state),
      .pending_o      (pending),
      .commit_err_o   (commit_err),
      .loaded_o       (loaded),
      .set_id_o       (set_id),
      .running_o      (running),
      .bx_o           (bx),
      .orbit_o        (orbit),
      .evt_o          (evt_timing)
  );

  // LINK ALIGNER
  sl_link_align #(
      .CFG(CFG)
  ) u_align (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .rst_vote_ni   (rst_vote_n),
      .link_data_i   (link_data),
      .link_valid_i  (link_valid),
      .tick_i        (tick),
      .tcfg_i        (tcfg),
      .rd_seq_i      (rd_seq),
      .rd_xrec_i     (rd_xrec),
      .sync_hist_i   (sync_hist),
      .link_reset_i  (link_reset),
      .lane_enable_i (lane_enable),
      .lane_realign_i(lane_realign),
      .aligned_o     (aligned),
      .lane_status_o (lane_status),
      .evt_o         (evt_align)
  );

  // UNPACKER AND NORMALIZER
  sl_unpack_norm #(
      .CFG(CFG)
  ) u_norm (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .aligned_i   (aligned),
      .tick_i      (tick),
      .fcfg_i      (fcfg),
      .cfg_switch_i(cfg_switch),
      .features_o  (features),
      .evt_o       (evt_norm)
  );

  // MAC ARRAY
  sl_mac_array #(
      .CFG(CFG)
  ) u_mac (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .rst_vote_ni (rst_vote_n),
      .features_i  (features),
      .tick_i      (tick),
      .slot_i      (slot),
      .cfg_switch_i(cfg_switch),
      .fcfg_i      (fcfg),
      .wbus_i      (wbus),
      .acc_o       (acc),
      .repair_o    (repair),
      .evt_o       (evt_mac)
  );

  // WEIGHT STORE
  sl_weight_store #(
      .CFG   (CFG),
      .wreq_t(sl_wreq_t),
      .wrsp_t(sl_wrsp_t)
  ) u_store (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .rst_vote_ni(rst_vote_n),
      .tick_i     (tick),
      .repair_i   (repair),
      .store_cmd_i(store_cmd),
      .wreq_i     (wreq),
      .wbus_o     (wbus),
      .store_sts_o(store_sts),
      .wrsp_o     (wrsp),
      .evt_o      (evt_store)
  );

  // FRAME BUILDER
  sl_frame_builder #(
      .CFG(CFG)
  ) u_frame (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .rst_vote_ni    (rst_vote_n),
      .acc_i          (acc),
      .tick_i         (tick),
      .tcfg_i         (tcfg),
      .wr_seq_i       (wr_seq),
      .out_seq_i      (out_seq),
      .out_xrec_i     (out_xrec),
      .out_warm_i     (out_warm),
      .cfg_switch_i   (cfg_switch),
      .fcfg_i         (fcfg),
      .out_data_o     (out_data),
      .out_strobe_o   (out_strobe),
      .pointuse_done_o(pointuse_done),
      .evt_o          (evt_frame)
  );

  // SLOW CONTROL
  sl_slow_ctrl #(
      .CFG      (CFG),
      .reg_req_t(sl_reg_req_t),
      .reg_rsp_t(sl_reg_rsp_t),
      .wreq_t   (sl_wreq_t),
      .wrsp_t   (sl_wrsp_t)
  ) u_slow (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .rst_vote_ni   (rst_vote_n),
      .scl_i         (scl_i),
      .sda_i         (sda_i),
      .i2c_addr_i    (i2c_addr),
      .evt_i         (evt_all),
      .lane_status_i (lane_status),
      .commit_i      (commit_state),
      .pending_i     (pending),
      .commit_err_i  (commit_err),
      .loaded_i      (loaded),
      .set_id_i      (set_id),
      .running_i     (running),
      .bx_i          (bx),
      .orbit_i       (orbit),
      .tcfg_i        (tcfg),
      .store_sts_i   (store_sts),
      .wrsp_i        (wrsp),
      .sda_oe_o      (sda_oe),
      .fcfg_o        (fcfg),
      .tcfg_shadow_o (tcfg_shadow),
      .commit_req_o  (commit_req),
      .lane_enable_o (lane_enable),
      .lane_realign_o(lane_realign),
      .wreq_o        (wreq),
      .evt_o         (evt_slow)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_strobe_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_strobe |-> ##1 !out_strobe [* 10] ##1 out_strobe);
  a_strobe_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_strobe));
`endif

endmodule
