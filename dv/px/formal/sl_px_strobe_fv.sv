// Proof harness: out_strobe comes exactly once in every 8 cycles from crossing 1 on.
module sl_px_strobe_fv
  import sl_px_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    bx_marker_i,
    input logic              [7:0] fcmd_i,
    input sl_px_rcfg_t             rcfg_shadow_i,
    input sl_px_event_t            head_i,
    input logic                    head_valid_i,
    input sl_px_mem_rd_rsp_t       mem_rd_rsp_i
);

  localparam int unsigned SlotCycles = SL_PX_CFG.slot_cycles;

  sl_px_tick_t [2:0] tick;
  sl_px_rcfg_t [2:0] rcfg;
  sl_px_cmd_t [2:0] cmd;
  logic strobe;

  // TIMING AND READOUT
  // Every other input of the readout is free, so the strobe is shown not to
  // depend on the queue, the memory or the FIFO level.
  /* verilator lint_off PINCONNECTEMPTY */
  sl_px_timing #(
      .CFG(SL_PX_CFG)
  ) u_timing (
      .clk_i        (clk_i),
      .rst_ni       ({3{rst_ni}}),
      .rst_vote_ni  (rst_ni),
      .bx_marker_i  (bx_marker_i),
      .fcmd_i       (fcmd_i),
      .rcfg_shadow_i(rcfg_shadow_i),
      .tick_o       (tick),
      .rcfg_o       (rcfg),
      .cmd_o        (cmd),
      .trig_o       (),
      .close_o      (),
      .close_bx_o   (),
      .ts_o         (),
      .running_o    (),
      .bx_o         (),
      .orbit_o      (),
      .event_count_o(),
      .cfg_refused_o(),
      .evt_o        ()
  );

  sl_px_readout #(
      .CFG(SL_PX_CFG)
  ) u_readout (
      .clk_i       (clk_i),
      .rst_ni      ({3{rst_ni}}),
      .rst_vote_ni (rst_ni),
      .tick_i      (tick),
      .rcfg_i      (rcfg),
      .cmd_i       (cmd),
      .head_i      (head_i),
      .head_valid_i({3{head_valid_i}}),
      .pop_o       (),
      .retire_o    (),
      .mem_rd_req_o(),
      .mem_rd_rsp_i(mem_rd_rsp_i),
      .out_data_o  (),
      .out_strobe_o(strobe),
      .evt_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STROBE SPACING
  logic running;
  logic [3:0] since_q;  // cycles since the last strobe
  logic seen_q;
  logic [3:0] run_age_q;  // cycles since the slot started

  assign running = tick[0].running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q <= '0;
      seen_q <= 1'b0;
      run_age_q <= '0;
    end else begin
      if (strobe) begin
        since_q <= '0;
        seen_q  <= 1'b1;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (running && run_age_q != '1) begin
        run_age_q <= run_age_q + 1'b1;
      end
    end
  end

  // ASSERTIONS
  // The slot starts in cycle 1 of the first slot, so the first strobe, in
  // cycle 0 of crossing 1, comes 7 cycles later.
`ifdef FORMAL
  logic init_done = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done <= 1'b1;
    assume (rst_ni == init_done);
    if (init_done && rst_ni) begin
      if (strobe) assert (running && tick[0].cyc == '0);
      if (seen_q) assert (since_q <= 4'(SlotCycles - 1));
      if (seen_q && strobe) assert (since_q == 4'(SlotCycles - 1));
      if (!seen_q && running) assert (run_age_q <= 4'(SlotCycles - 1));
      if (!seen_q && strobe) assert (run_age_q == 4'(SlotCycles - 1));
    end
  end
`else
  a_strobe_cycle_0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe |-> running && tick[0].cyc == '0);
  a_strobe_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seen_q && strobe |-> since_q == 4'(SlotCycles - 1));
  a_strobe_no_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seen_q |-> since_q <= 4'(SlotCycles - 1));
  a_strobe_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seen_q && running |-> run_age_q <= 4'(SlotCycles - 1));
  a_strobe_first_at :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !seen_q && strobe |-> run_age_q == 4'(SlotCycles - 1));
`endif

endmodule
