// Slot timebase, fast commands, crossing history and commit sequencing.
module sl_timing
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                                           clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic          [       2:0]                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [       7:0]                     fcmd_i,
    input  logic                                           bx_marker_i,
    input  sl_tcfg_t                                       tcfg_shadow_i,
    input  logic          [       2:0]                     commit_req_i,
    input  sl_store_sts_t                                  store_sts_i,
    input  logic          [       2:0]                     pointuse_done_i,
    output sl_tick_t      [       2:0]                     tick_o,
    output sl_tcfg_t      [       2:0]                     tcfg_o,
    output logic          [       2:0][          SeqW-1:0] rd_seq_o,
    output sl_xrec_t                                       rd_xrec_o,
    output logic          [       2:0][CFG.hist_depth-1:0] sync_hist_o,
    output logic          [       2:0]                     link_reset_o,
    output sl_slot_e      [       2:0]                     slot_o,
    output logic          [       2:0]                     cfg_switch_o,
    output logic          [       2:0][          SeqW-1:0] wr_seq_o,
    output logic          [       2:0][          SeqW-1:0] out_seq_o,
    output sl_xrec_t                                       out_xrec_o,
    output logic          [       2:0]                     out_warm_o,
    output sl_store_cmd_t                                  store_cmd_o,
    output sl_commit_e                                     commit_o,
    output logic          [       2:0]                     pending_o,
    output logic          [       1:0]                     commit_err_o,
    output logic                                           loaded_o,
    output logic                                           set_id_o,
    output logic                                           running_o,
    output logic          [   BxW-1:0]                     bx_o,
    output logic          [OrbitW-1:0]                     orbit_o,
    output sl_evt_t                                        evt_o
);

  localparam int unsigned AgeMax = (CFG.warmup > CFG.hist_depth) ? CFG.warmup : CFG.hist_depth;
  localparam int unsigned AgeW = $clog2(AgeMax + 1);
  localparam logic [CycleW-1:0] CycHistCheck = 4'd2;  // rd_xrec valid
  localparam sl_evt_t OwnEvents = (sl_evt_t'(1) << EvTmrTiming) | (sl_evt_t'(1) << EvFcmdCorrected) |
      (sl_evt_t'(1) << EvFcmdDetected) | (sl_evt_t'(1) << EvOrbitError) |
      (sl_evt_t'(1) << EvHistEcc) | (sl_evt_t'(1) << EvPhaseError);

  logic [CycleW-1:0] cyc;
  logic run;
  logic [SeqW-1:0] seq;
  logic boundary;
  logic [BxW-1:0] bx_next;
  logic orbit_error;
  logic hist_we;
  sl_xrec_t xrec;
  logic [AgeW-1:0] age;
  logic phase_error;
  logic count_mismatch;
  sl_cmd_e cmd;
  logic fcmd_corrected;
  logic fcmd_detected;
  sl_tcfg_t tcfg;
  logic commit_mismatch;
  logic [HistAw-1:0] rd_addr;
  logic [HistAw-1:0] out_addr;
  logic hist_ecc;
  logic counting;  // mismatches counted, two cycles after the release
  logic release_mismatch;
  sl_evt_t evt_d;
  sl_evt_t evt_q;

  // COUNTERS
  sl_slot_count #(
      .CFG(CFG)
  ) u_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bx_marker_i  (bx_marker_i),
      .cmd_i        (cmd),
      .orbit_len_i  (tcfg.orbit_len),
      .align_i      (tcfg.align),
      .tick_o       (tick_o),
      .cyc_o        (cyc),
      .run_o        (run),
      .seq_o        (seq),
      .bx_o         (bx_o),
      .orbit_o      (orbit_o),
      .boundary_o   (boundary),
      .bx_next_o    (bx_next),
      .orbit_error_o(orbit_error),
      .hist_we_o    (hist_we),
      .xrec_o       (xrec),
      .age_o        (age),
      .wr_seq_o     (wr_seq_o),
      .sync_hist_o  (sync_hist_o),
      .link_reset_o (link_reset_o),
      .out_warm_o   (out_warm_o),
      .phase_error_o(phase_error),
      .mismatch_o   (count_mismatch)
  );

  assign running_o = run;

  // FAST COMMANDS
  sl_fcmd_decode u_fcmd (
      .clk_i      (clk_i),
      .fcmd_i     (fcmd_i),
      .cyc_i      (cyc),
      .decode_i   (run && cyc == CycFcmdDecode),
      .cmd_o      (cmd),
      .corrected_o(fcmd_corrected),
      .detected_o (fcmd_detected)
  );

  // COMMIT
  sl_commit_seq #(
      .CFG(CFG)
  ) u_commit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .commit_req_i   (commit_req_i),
      .store_sts_i    (store_sts_i),
      .pointuse_done_i(pointuse_done_i),
      .tcfg_shadow_i  (tcfg_shadow_i),
      .cyc_i          (cyc),
      .boundary_i     (boundary),
      .bx_next_i      (bx_next),
      .orbit_error_i  (orbit_error),
      .tcfg_o         (tcfg_o),
      .tcfg_voted_o   (tcfg),
      .slot_o         (slot_o),
      .cfg_switch_o   (cfg_switch_o),
      .store_cmd_o    (store_cmd_o),
      .commit_o       (commit_o),
      .pending_o      (pending_o),
      .commit_err_o   (commit_err_o),
      .loaded_o       (loaded_o),
      .set_id_o       (set_id_o),
      .mismatch_o     (commit_mismatch)
  );

  // SEQUENCE NUMBERS
  for (genvar k = 0; k < 3; k++) begin : g_seq
    assign rd_seq_o[k]  = tick_o[k].seq - SeqW'(tcfg_o[k].align);
    assign out_seq_o[k] = tick_o[k].seq + 1'b1 - SeqW'(tcfg_o[k].latency);
  end

  assign rd_addr  = HistAw'(seq - SeqW'(tcfg.align));
  assign out_addr = HistAw'(seq + 1'b1 - SeqW'(tcfg.latency));

  // CROSSING HISTORY
  sl_xing_hist #(
      .CFG  (CFG),
      .AGE_W(AgeW)
  ) u_hist (
      .clk_i      (clk_i),
      .we_i       (hist_we),
      .waddr_i    (HistAw'(seq)),
      .wrec_i     (xrec),
      .rd_addr_i  (rd_addr),
      .out_addr_i (out_addr),
      .rd_check_i (run && cyc == CycHistCheck),
      .out_check_i(run && cyc == CycDlineRead),
      .age_i      (age),
      .rd_xrec_o  (rd_xrec_o),
      .out_xrec_o (out_xrec_o),
      .ecc_o      (hist_ecc)
  );

  // RELEASE MASK
  sl_release_mask u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .counting_o(counting),
      .mismatch_o(release_mismatch)
  );

  // EVENTS
  always_comb begin
    evt_d = '0;
    evt_d[EvTmrTiming] = counting && (count_mismatch || commit_mismatch || release_mismatch);
    evt_d[EvFcmdCorrected] = fcmd_corrected;
    evt_d[EvFcmdDetected] = fcmd_detected;
    evt_d[EvOrbitError] = orbit_error;
    evt_d[EvHistEcc] = hist_ecc;
    evt_d[EvPhaseError] = phase_error;
  end

  // Every source is idle while the copies are in reset, so the event flops
  // clear within one clock of reset and need no reset of their own.
  always_ff @(posedge clk_i) begin
    evt_q <= evt_d;
  end

  assign evt_o = evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_own_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) (evt_o & ~OwnEvents) == '0);
`endif

endmodule
