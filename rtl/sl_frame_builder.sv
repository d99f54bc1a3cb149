// Frame builder: requantization, anomaly flag, frame CRC, delay line and output stage.
module sl_frame_builder
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                                                     clk_i,
    // Assertions sample the resets to stay quiet while any copy is held.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  [                  2:0]            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                     rst_vote_ni,
    input  sl_types#(CFG)::acc_t                                     acc_i,
    input  sl_tick_t              [                  2:0]            tick_i,
    // Only assertions read the active timing, which reaches the logic through out_seq.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_tcfg_t              [                  2:0]            tcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [                  2:0][ SeqW-1:0] wr_seq_i,
    input  logic                  [                  2:0][ SeqW-1:0] out_seq_i,
    input  sl_xrec_t                                                 out_xrec_i,
    input  logic                  [                  2:0]            out_warm_i,
    input  logic                  [                  2:0]            cfg_switch_i,
    // The normalizer and the MAC array take the other fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_types#(CFG)::fcfg_t                                    fcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  [CFG.num_out_links-1:0][LinkW-1:0] out_data_o,
    output logic                                                     out_strobe_o,
    output logic                  [                  2:0]            pointuse_done_o,
    output sl_evt_t                                                  evt_o
);

  localparam int unsigned AddrW = $clog2(CFG.hist_depth);
  localparam logic [CycleW-1:0] CycFirst = '0;
  localparam logic [CycleW-1:0] CycWrite = 4'd8;  // one cycle ahead of the delay-line read
  localparam logic [CycleW-1:0] CycLast = CycleW'(CFG.slot_cycles - 1);

  // Crossings left in a configuration switch, counted down in cycle 0. The
  // frame read in x_0 arrives four crossings after the pulse, so the new
  // values are loaded at the end of the crossing before it.
  localparam int unsigned SwitchW = 3;
  localparam logic [SwitchW-1:0] SwitchStart = 3'd5;
  localparam logic [SwitchW-1:0] SwitchLoad = 3'd2;
  localparam logic [SwitchW-1:0] SwitchWritten = 3'd1;

  typedef struct packed {
    logic [CFG.num_latent-1:0][BiasW-1:0] dense_bias;
    logic [ShiftW-1:0] dense_shift;
    logic [CFG.num_latent-1:0][LatentW-1:0] latent_ref;
    logic [ThreshW-1:0] threshold;
  } active_cfg_t;

  typedef logic [CFG.num_out_links-1:0][LinkW-1:0] out_data_t;

  localparam active_cfg_t ActiveReset = '{threshold: '1, default: '0};

  logic [2:0][CycleW:0] phase_copies;
  logic run;
  logic [CycleW-1:0] cyc;
  logic [SeqW-1:0] wr_seq;
  logic [SwitchW-1:0] switch_q;
  logic [2:0][SwitchW-1:0] switch_d;
  logic switch_mismatch;
  active_cfg_t active_q;
  active_cfg_t shadow;
  logic [2:0][$bits(active_cfg_t)-1:0] active_d;
  logic active_mismatch;
  // Input copies are checked where they are made, and only the voted value of
  // an own register is read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic tick_mismatch;
  logic wr_seq_mismatch;
  logic [2:0][SwitchW-1:0] switch_copies;
  logic [2:0][$bits(active_cfg_t)-1:0] active_copies;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CFG.num_latent-1:0][LatentW-1:0] latent;
  logic [L1W-1:0] l1;
  sl_frame_t frame;
  sl_dline_entry_t write_entry;
  logic write_en;
  logic [AddrW-1:0] raddr;
  sl_dline_entry_t read_entry;
  logic read_single;
  logic read_double;
  sl_frame_t out_frame;
  logic out_ecc;
  logic out_stamp_err;
  logic out_dropped;
  logic out_tmr_err;
  logic [2:0] out_strobe_copies;
  logic pointuse_q;
  logic [2:0] pointuse_d;
  logic [2:0] pointuse_copies;
  logic pointuse_mismatch;
  sl_evt_t evt_q;

  // VOTE INPUTS
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      phase_copies[k] = {tick_i[k].run, tick_i[k].cyc};
    end
  end

  sl_voter #(
      .WIDTH(CycleW + 1)
  ) u_tick_vote (
      .in_i      (phase_copies),
      .out_o     ({run, cyc}),
      .mismatch_o(tick_mismatch)
  );

  sl_voter #(
      .WIDTH(SeqW)
  ) u_wr_seq_vote (
      .in_i      (wr_seq_i),
      .out_o     (wr_seq),
      .mismatch_o(wr_seq_mismatch)
  );

  // CONFIGURATION SWITCH
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      if (cfg_switch_i[k]) begin
        switch_d[k] = SwitchStart;
      end else if (tick_i[k].run && tick_i[k].cyc == CycFirst && switch_q != '0) begin
        switch_d[k] = switch_q - SwitchW'(1'b1);
      end else begin
        switch_d[k] = switch_q;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH(SwitchW)
  ) u_switch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (switch_d),
      .q_o       (switch_q),
      .copies_o  (switch_copies),
      .mismatch_o(switch_mismatch)
  );

  // ACTIVE CONFIGURATION
  always_comb begin
    shadow.dense_bias  = fcfg_i.dense_bias;
    shadow.dense_shift = fcfg_i.dense_shift;
    shadow.latent_ref  = fcfg_i.latent_ref;
    shadow.threshold   = fcfg_i.threshold;
  end

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      if (tick_i[k].run && tick_i[k].cyc == CycLast && switch_q == SwitchLoad) begin
        active_d[k] = shadow;
      end else begin
        active_d[k] = active_q;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(active_cfg_t)),
      .RESET_VALUE(ActiveReset)
  ) u_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (active_d),
      .q_o       (active_q),
      .copies_o  (active_copies),
      .mismatch_o(active_mismatch)
  );

  // DATAPATH
  // The accumulators and context are held for the whole crossing, so a stage
  // reads the registers of earlier stages directly instead of carrying them.
  // The stages end in cycle 0 (bias), 1 (rounding), 2 (clamp), 3 (distance and
  // body CRC), 4 (L1), 5 (threshold), 6 (CRC fix-up) and 7 (ECC), and the
  // delay line is written in cycle 8.

  // REQUANTIZE
  sl_requant #(
      .CFG(CFG)
  ) u_requant (
      .clk_i   (clk_i),
      .acc_i   (acc_i.acc),
      .bias_i  (active_q.dense_bias),
      .shift_i (active_q.dense_shift),
      .latent_o(latent)
  );

  // L1 DISTANCE
  sl_l1_distance #(
      .CFG(CFG)
  ) u_l1 (
      .clk_i   (clk_i),
      .latent_i(latent),
      .ref_i   (active_q.latent_ref),
      .l1_o    (l1)
  );

  // FRAME
  sl_frame_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk_i      (clk_i),
      .ctx_i      (acc_i.ctx),
      .latent_i   (latent),
      .l1_i       (l1),
      .threshold_i(active_q.threshold),
      .frame_o    (frame)
  );

  // DELAY LINE
  assign write_entry = '{valid: 1'b1, stamp: wr_seq[SeqW-1-:StampW], frame: frame};
  assign write_en = run && cyc == CycWrite;

  sl_delay_line #(
      .CFG(CFG)
  ) u_dline (
      .clk_i   (clk_i),
      .entry_i (write_entry),
      .we_i    (write_en),
      .waddr_i (wr_seq[AddrW-1:0]),
      .raddr_i (raddr),
      .entry_o (read_entry),
      .single_o(read_single),
      .double_o(read_double)
  );

  // OUTPUT STAGE
  sl_frame_out #(
      .CFG(CFG)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_vote_ni(rst_vote_ni),
      .run_i      (run),
      .cyc_i      (cyc),
      .tick_i     (tick_i),
      .out_seq_i  (out_seq_i),
      .out_xrec_i (out_xrec_i),
      .out_warm_i (out_warm_i),
      .raddr_o    (raddr),
      .entry_i    (read_entry),
      .single_i   (read_single),
      .double_i   (read_double),
      .frame_o    (out_frame),
      .strobe_o   (out_strobe_copies),
      .ecc_o      (out_ecc),
      .stamp_err_o(out_stamp_err),
      .dropped_o  (out_dropped),
      .tmr_err_o  (out_tmr_err)
  );

  assign out_data_o = out_data_t'(out_frame);

  // The strobe copies disagree only after an upset, which sl_frame_out counts.
  /* verilator lint_off PINCONNECTEMPTY */
  sl_voter #(
      .WIDTH(1)
  ) u_strobe_vote (
      .in_i      (out_strobe_copies),
      .out_o     (out_strobe_o),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // POINT OF USE
  // Kept in three copies that the commit sequencer votes, because one upset
  // flop could otherwise end a commit's pending state early.
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      pointuse_d[k] = tick_i[k].run && tick_i[k].cyc == CycWrite && switch_q == SwitchWritten;
    end
  end

  sl_tmr_reg #(
      .WIDTH(1)
  ) u_pointuse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (pointuse_d),
      .q_o       (pointuse_q),
      .copies_o  (pointuse_copies),
      .mismatch_o(pointuse_mismatch)
  );

  // EVENTS
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      evt_q[EvTmrFrame] <= switch_mismatch || active_mismatch || pointuse_mismatch || out_tmr_err;
      evt_q[EvDlineEcc] <= out_ecc;
      evt_q[EvStampMismatch] <= out_stamp_err;
      evt_q[EvDropped] <= out_dropped;
    end
  end

  assign pointuse_done_o = pointuse_copies;
  assign evt_o = evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The frame layout holds exactly NumLatent codes and a stamp cut from the package's SeqW.
  initial begin
    assert (CFG.num_latent == NumLatent && CFG.seq_w == SeqW && CFG.stamp_w == StampW
            && CFG.bx_w == BxW)
    else $error("sl_frame_builder: frame and timebase widths are fixed by the package");
  end

  logic in_reset;

  assign in_reset = rst_ni != 3'b111;

  logic cfg_switch;

  assign cfg_switch = (cfg_switch_i[0] & cfg_switch_i[1]) | (cfg_switch_i[1] & cfg_switch_i[2]) |
      (cfg_switch_i[0] & cfg_switch_i[2]);

  function automatic logic [SeqW-1:0] majority(input logic [2:0][SeqW-1:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  logic [2:0][SeqW-1:0] seq_copies;
  logic [2:0][SeqW-1:0] latency_copies;
  logic [SeqW-1:0] out_seq_voted;
  logic [SeqW-1:0] out_seq_expected;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      seq_copies[k] = tick_i[k].seq;
      latency_copies[k] = SeqW'(tcfg_i[k].latency);
    end
    out_seq_voted = majority(out_seq_i);
    out_seq_expected = majority(seq_copies) + SeqW'(1'b1) - majority(latency_copies);
  end

  a_out_seq :
  assert property (@(posedge clk_i) disable iff (in_reset)
    run && cyc == CycDlineRead |-> out_seq_voted == out_seq_expected);
  a_switch_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) cfg_switch |-> run && cyc == CycFirst);
  a_switch_idle :
  assert property (@(posedge clk_i) disable iff (in_reset) cfg_switch |-> switch_q == '0);
  a_pointuse_pulse :
  assert property (@(posedge clk_i) disable iff (in_reset) pointuse_q |=> !pointuse_q);
  a_own_events :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    (evt_q & ~(sl_evt_t'(1) << EvTmrFrame | sl_evt_t'(1) << EvDlineEcc |
               sl_evt_t'(1) << EvStampMismatch | sl_evt_t'(1) << EvDropped)) == '0);
`endif

endmodule
