// Proof harness: the output strobe keeps its spacing under single upsets.
module sl_strobe_fv
  import sl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic bx_marker_i,
    input sl_cmd_e cmd_i,
    input logic [BxW-1:0] orbit_len_i,
    input logic [AlignW-1:0] align_i,
    input logic [1:0] victim_i,
    input sl_tick_t flip_i,
    input logic [1:0] strobe_victim_i,
    input logic [2:0][SeqW-1:0] out_seq_i,
    input sl_xrec_t out_xrec_i,
    input logic [2:0] out_warm_i,
    input sl_dline_entry_t entry_i,
    input logic single_i,
    input logic double_i
);

  sl_tick_t [2:0] tick;
  sl_tick_t [2:0] tick_seen;
  logic upset;
  logic upset_q;
  logic [2:0][CycleW:0] phase_copies;
  logic run;
  logic [CycleW-1:0] cyc;
  logic [2:0] strobe_copies;
  logic [2:0] strobe_seen;
  logic strobe;
  logic [3:0] since_q;
  logic seen_q;

  // TIMEBASE
  /* verilator lint_off PINCONNECTEMPTY */
  sl_slot_count u_count (
      .clk_i        (clk_i),
      .rst_ni       ({3{rst_ni}}),
      .bx_marker_i  (bx_marker_i),
      .cmd_i        (cmd_i),
      .orbit_len_i  (orbit_len_i),
      .align_i      (align_i),
      .tick_o       (tick),
      .cyc_o        (),
      .run_o        (),
      .seq_o        (),
      .bx_o         (),
      .orbit_o      (),
      .boundary_o   (),
      .bx_next_o    (),
      .orbit_error_o(),
      .hist_we_o    (),
      .xrec_o       (),
      .age_o        (),
      .wr_seq_o     (),
      .sync_hist_o  (),
      .link_reset_o (),
      .out_warm_o   (),
      .phase_error_o(),
      .mismatch_o   ()
  );

  // UPSET MODEL
  // The phase register takes its next state from the voted value, so a flip
  // of one copy shows on that copy's output for one cycle and nowhere else
  // (the triplicated-register proof covers the repair). The flip is applied
  // there, in any bit of one copy, never in two cycles running.
  assign upset = flip_i != '0 && victim_i != 2'd3;

  for (genvar k = 0; k < 3; k++) begin : g_upset
    assign tick_seen[k] = (upset && victim_i == 2'(k)) ? tick[k] ^ flip_i : tick[k];
  end

  // TICK VOTE
  // As in the frame builder, which hands the voted phase to the output stage.
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      phase_copies[k] = {tick_seen[k].run, tick_seen[k].cyc};
    end
  end

  sl_voter #(
      .WIDTH(CycleW + 1)
  ) u_tick_vote (
      .in_i      (phase_copies),
      .out_o     ({run, cyc}),
      .mismatch_o()
  );

  // OUTPUT STAGE
  sl_frame_out u_out (
      .clk_i      (clk_i),
      .rst_ni     ({3{rst_ni}}),
      .rst_vote_ni(rst_ni),
      .run_i      (run),
      .cyc_i      (cyc),
      .tick_i     (tick_seen),
      .out_seq_i  (out_seq_i),
      .out_xrec_i (out_xrec_i),
      .out_warm_i (out_warm_i),
      .raddr_o    (),
      .entry_i    (entry_i),
      .single_i   (single_i),
      .double_i   (double_i),
      .frame_o    (),
      .strobe_o   (strobe_copies),
      .ecc_o      (),
      .stamp_err_o(),
      .dropped_o  (),
      .tmr_err_o  ()
  );

  // STROBE REGISTER UPSETS
  // Every copy of the strobe register loads in every cycle, so a flip of one
  // copy is wrong at its output until the next edge and nowhere else. Any
  // one copy may be flipped in any cycle, also in cycles running.
  for (genvar k = 0; k < 3; k++) begin : g_strobe_upset
    assign strobe_seen[k] = strobe_copies[k] ^ (strobe_victim_i == 2'(k));
  end

  // As in the frame builder, which votes the copies at the port.
  sl_voter #(
      .WIDTH(1)
  ) u_strobe_vote (
      .in_i      (strobe_seen),
      .out_o     (strobe),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STROBE SPACING
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      seen_q  <= 1'b0;
      upset_q <= 1'b0;
    end else begin
      upset_q <= upset;
      if (strobe) begin
        since_q <= '0;
        seen_q  <= 1'b1;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  logic init_done = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done <= 1'b1;
    if (!init_done) assume (!rst_ni);
    else assume (rst_ni);
    if (upset_q) assume (!upset);
    if (init_done && rst_ni && seen_q) begin
      assert (since_q <= 4'd10);
      if (strobe) assert (since_q == 4'd10);
    end
  end
`else
  a_single_upset : assume property (@(posedge clk_i) disable iff (!rst_ni) upset |=> !upset);
  a_strobe_spacing : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seen_q && strobe |-> since_q == 4'd10);
  a_strobe_no_gap : assert property (@(posedge clk_i) disable iff (!rst_ni)
    seen_q |-> since_q <= 4'd10);
`endif

endmodule
