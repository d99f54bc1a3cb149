// Output stage: delay-line read check, sequence rules and the output register.
module sl_frame_out
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned AddrW = $clog2(CFG.hist_depth)
) (
    input  logic                                   clk_i,
    // Assertions sample the resets to stay quiet while any copy is held.
    /* verilator lint_off SYNCASYNCNET */
    input  logic            [       2:0]           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                   rst_vote_ni,
    input  logic                                   run_i,
    input  logic            [CycleW-1:0]           cyc_i,
    input  sl_tick_t        [       2:0]           tick_i,
    input  logic            [       2:0][SeqW-1:0] out_seq_i,
    // Only the BX of the record is sent.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_xrec_t                               out_xrec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [       2:0]           out_warm_i,
    output logic            [ AddrW-1:0]           raddr_o,
    input  sl_dline_entry_t                        entry_i,
    input  logic                                   single_i,
    input  logic                                   double_i,
    output sl_frame_t                              frame_o,
    output logic            [       2:0]           strobe_o,
    output logic                                   ecc_o,
    output logic                                   stamp_err_o,
    output logic                                   dropped_o,
    output logic                                   tmr_err_o
);

  localparam logic [CycleW-1:0] CycCheck = CycleW'(CFG.slot_cycles - 1);
  localparam logic [StatusW-1:0] StampStatus = StatusW'((1 << StEmpty) | (1 << StStamp));

  logic [SeqW-1:0] out_seq;
  logic out_warm;
  logic [SeqW-1:0] last_sent;
  logic [2:0][SeqW-1:0] last_sent_d;
  // Input copies are checked where they are made, and only the voted value of
  // an own register is read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic seq_mismatch;
  logic warm_mismatch;
  logic [2:0][SeqW-1:0] last_sent_copies;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [BxW-1:0] stamp_tag_q;
  sl_frame_t stamp_body;
  logic [CrcW-1:0] stamp_crc;
  sl_frame_t stamp_frame;
  logic [SeqW-1:0] seq_step;
  logic later;
  logic entry_ok;
  logic use_entry;
  logic send;
  sl_frame_t frame_q;
  logic strobe;
  logic strobe_mismatch;
  logic last_sent_mismatch;

  // VOTE INPUTS
  sl_voter #(
      .WIDTH(SeqW)
  ) u_seq_vote (
      .in_i      (out_seq_i),
      .out_o     (out_seq),
      .mismatch_o(seq_mismatch)
  );

  sl_voter #(
      .WIDTH(1)
  ) u_warm_vote (
      .in_i      (out_warm_i),
      .out_o     (out_warm),
      .mismatch_o(warm_mismatch)
  );

  assign raddr_o = out_seq[AddrW-1:0];

  // LAST SENT CROSSING
  // Each copy takes its own out_seq and cycle, so one upset input copy cannot
  // move all three.
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      logic [SeqW-1:0] step;
      logic advance;
      step = out_seq_i[k] - last_sent;
      advance = out_warm_i[k] || (step != '0 && !step[SeqW-1]);
      if (tick_i[k].run && tick_i[k].cyc == CycCheck && advance) begin
        last_sent_d[k] = out_seq_i[k];
      end else begin
        last_sent_d[k] = last_sent;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH(SeqW)
  ) u_last_sent (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (last_sent_d),
      .q_o       (last_sent),
      .copies_o  (last_sent_copies),
      .mismatch_o(last_sent_mismatch)
  );

  // STAMP FRAME
  always_ff @(posedge clk_i) begin
    stamp_tag_q <= out_warm ? '0 : out_xrec_i.bx;
  end

  always_comb begin
    stamp_body = '0;
    stamp_body.tag = stamp_tag_q;
    stamp_body.status = StampStatus;
  end

  // Only the tag bits vary, so synthesis keeps a 12-input XOR network.
  sl_crc8 #(
      .DATA_W(FrameW - CrcW),
      .POLY  (CrcPoly)
  ) u_stamp_crc (
      .data_i(stamp_body[FrameW-1:CrcW]),
      .crc_o (stamp_crc)
  );

  always_comb begin
    stamp_frame = stamp_body;
    stamp_frame.crc = stamp_crc;
  end

  // SEQUENCE RULES
  assign seq_step = out_seq - last_sent;
  assign later = seq_step != '0 && !seq_step[SeqW-1];
  assign use_entry = !out_warm && later;
  assign entry_ok = entry_i.valid && entry_i.stamp == out_seq[SeqW-1-:StampW] && !double_i;
  assign send = run_i && cyc_i == CycCheck;

  // OUTPUT REGISTER
  // A flip here spoils one frame at most, so the frame register stays single.
  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      frame_q <= '0;
    end else begin
      if (send) begin
        if (use_entry && entry_ok) begin
          frame_q <= entry_i.frame;
        end else begin
          frame_q <= stamp_frame;
        end
      end
    end
  end

  assign frame_o = frame_q;

  // OUTPUT STROBE
  // The copies leave unvoted and are voted at the port.
  sl_tmr_reg #(
      .WIDTH(1)
  ) u_strobe (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{send}}),
      .q_o       (strobe),
      .copies_o  (strobe_o),
      .mismatch_o(strobe_mismatch)
  );

  assign tmr_err_o = last_sent_mismatch || strobe_mismatch;

  // EVENTS
  assign ecc_o = send && use_entry && single_i;
  assign stamp_err_o = send && use_entry && !entry_ok;
  assign dropped_o = send && use_entry && seq_step != SeqW'(1'b1);

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned QuietCycles = CFG.slot_cycles - 1;

  logic in_reset;

  assign in_reset = rst_ni != 3'b111;

  a_strobe_cycle :
  assert property (@(posedge clk_i) disable iff (in_reset) strobe |-> cyc_i == CycOut);
  a_strobe_period :
  assert property (@(posedge clk_i) disable iff (in_reset)
    strobe && run_i |-> ##1 !strobe [* QuietCycles] ##1 strobe);
  a_warm_stable :
  assert property (@(posedge clk_i) disable iff (in_reset) send |-> out_warm == $past(out_warm));
`endif

endmodule
