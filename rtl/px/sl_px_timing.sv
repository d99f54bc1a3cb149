// Slot timebase, crossing counters, fast commands and run configuration of the pixel block.
module sl_px_timing
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG
) (
    input  logic                      clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic         [       2:0] rst_ni,
    input  logic                      rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      bx_marker_i,
    input  logic         [       7:0] fcmd_i,
    input  sl_px_rcfg_t               rcfg_shadow_i,
    output sl_px_tick_t  [       2:0] tick_o,
    output sl_px_rcfg_t  [       2:0] rcfg_o,
    output sl_px_cmd_t   [       2:0] cmd_o,
    output sl_px_trig_t  [       2:0] trig_o,
    output sl_px_close_t [       2:0] close_o,
    output logic         [   BxW-1:0] close_bx_o,
    output logic         [   TsW-1:0] ts_o,
    output logic                      running_o,
    output logic         [   BxW-1:0] bx_o,
    output logic         [OrbitW-1:0] orbit_o,
    output logic         [EventW-1:0] event_count_o,
    output logic                      cfg_refused_o,
    output sl_px_evt_t                evt_o
);

  localparam sl_px_evt_t OwnEvents = (sl_px_evt_t'(1) << EvTrigger) |
      (sl_px_evt_t'(1) << EvFcmdCorrected) | (sl_px_evt_t'(1) << EvFcmdDetected) |
      (sl_px_evt_t'(1) << EvOrbitError) | (sl_px_evt_t'(1) << EvPhaseError) |
      (sl_px_evt_t'(1) << EvResync) | (sl_px_evt_t'(1) << EvTmrTiming) |
      (sl_px_evt_t'(1) << EvBufSingle) | (sl_px_evt_t'(1) << EvBufDouble);
  localparam int unsigned LabelDepth = 32;  // covers b = c - D - 1 for every D

  logic run;
  logic [CycleW-1:0] cyc;
  logic boundary;
  logic [TsW-1:0] seq;
  logic [SinceW-1:0] since;
  logic [2:0][TsW-1:0] seq_copies;
  logic [2:0][SinceW-1:0] since_copies;
  logic orbit_start;
  logic counter_reset;
  logic trigger;
  logic resync;
  logic fcmd_corrected;
  logic fcmd_detected;
  logic orbit_error;
  logic phase_error;
  logic count_mismatch;
  sl_px_rcfg_t [2:0] rcfg_copies;
  /* verilator lint_off UNUSEDSIGNAL */
  sl_px_rcfg_t rcfg;  // the lanes, table and trigger unit use the other fields
  /* verilator lint_on UNUSEDSIGNAL */
  logic rcfg_mismatch;
  sl_px_close_t close;
  logic label_single;
  logic label_double;
  logic counting;  // mismatches counted, two cycles after the release
  logic release_mismatch;
  sl_px_evt_t evt_d;
  sl_px_evt_t evt_q;

  // FAST COMMANDS
  sl_px_fcmd_decode u_fcmd (
      .clk_i          (clk_i),
      .fcmd_i         (fcmd_i),
      .cyc_i          (cyc),
      .decode_i       (boundary),
      .orbit_start_o  (orbit_start),
      .counter_reset_o(counter_reset),
      .trigger_o      (trigger),
      .resync_o       (resync),
      .corrected_o    (fcmd_corrected),
      .detected_o     (fcmd_detected)
  );

  // COUNTERS AND PULSES
  sl_px_slot_count #(
      .CFG(CFG)
  ) u_count (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bx_marker_i    (bx_marker_i),
      .orbit_start_i  (orbit_start),
      .counter_reset_i(counter_reset),
      .trigger_i      (trigger),
      .resync_i       (resync),
      .orbit_len_i    (rcfg.orbit_len),
      .latency_i      (rcfg.latency),
      .tick_o         (tick_o),
      .cmd_o          (cmd_o),
      .trig_o         (trig_o),
      .seq_copies_o   (seq_copies),
      .since_copies_o (since_copies),
      .run_o          (run),
      .cyc_o          (cyc),
      .boundary_o     (boundary),
      .seq_o          (seq),
      .ts_o           (ts_o),
      .since_o        (since),
      .bx_o           (bx_o),
      .orbit_o        (orbit_o),
      .event_o        (event_count_o),
      .orbit_error_o  (orbit_error),
      .phase_error_o  (phase_error),
      .mismatch_o     (count_mismatch)
  );

  assign running_o = run;

  // RUN CONFIGURATION
  sl_px_run_cfg #(
      .CFG(CFG)
  ) u_rcfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .apply_i   (resync),
      .shadow_i  (rcfg_shadow_i),
      .rcfg_o    (rcfg_copies),
      .rcfg_q_o  (rcfg),
      .refused_o (cfg_refused_o),
      .mismatch_o(rcfg_mismatch)
  );

  // CLOSING REQUEST
  // Each copy follows its own counters and configuration, so a flip reaches
  // one copy of the receivers only.
  for (genvar k = 0; k < 3; k++) begin : g_close
    assign close_o[k] = '{
            valid: since_copies[k] > SinceW'(rcfg_copies[k].drain),
            row: seq_copies[k] - TsW'(rcfg_copies[k].drain) - 1'b1
        };
    assign rcfg_o[k] = rcfg_copies[k];
  end

  assign close = '{valid: since > SinceW'(rcfg.drain), row: seq - TsW'(rcfg.drain) - 1'b1};

  // BX LABEL HISTORY
  sl_px_label_hist #(
      .DEPTH(LabelDepth)
  ) u_label (
      .clk_i      (clk_i),
      .rst_vote_ni(rst_vote_ni),
      .run_i      (run),
      .cyc_i      (cyc),
      .waddr_i    (seq[$clog2(LabelDepth)-1:0]),
      .bx_i       (bx_o),
      .raddr_i    (close.row[$clog2(LabelDepth)-1:0]),
      .valid_i    (close.valid),
      .close_bx_o (close_bx_o),
      .single_o   (label_single),
      .double_o   (label_double)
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
    evt_d[EvTrigger] = trigger;
    evt_d[EvResync] = resync;
    evt_d[EvFcmdCorrected] = fcmd_corrected;
    evt_d[EvFcmdDetected] = fcmd_detected;
    evt_d[EvOrbitError] = orbit_error;
    evt_d[EvPhaseError] = phase_error;
    evt_d[EvTmrTiming] = counting && (count_mismatch || rcfg_mismatch || release_mismatch);
    evt_d[EvBufSingle] = label_single;
    evt_d[EvBufDouble] = label_double;
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_own_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) (evt_o & ~OwnEvents) == '0);
  a_close_held :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) run && cyc != '0 |-> $stable(
      close
  ));
`endif

endmodule
