// Input link aligner: twelve lanes and the common aligned read.
module sl_link_align
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                                                             clk_i,
    // Assertions sample the reset copies to disable themselves, which is no synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     [              2:0]                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                             rst_vote_ni,
    input  logic                     [CFG.num_links-1:0][         LinkW-1:0] link_data_i,
    input  logic                     [CFG.num_links-1:0]                     link_valid_i,
    input  sl_tick_t                 [              2:0]                     tick_i,
    input  sl_tcfg_t                 [              2:0]                     tcfg_i,
    input  logic                     [              2:0][          SeqW-1:0] rd_seq_i,
    input  sl_xrec_t                                                         rd_xrec_i,
    input  logic                     [              2:0][CFG.hist_depth-1:0] sync_hist_i,
    input  logic                     [              2:0]                     link_reset_i,
    input  logic                     [CFG.num_links-1:0]                     lane_enable_i,
    input  logic                     [CFG.num_links-1:0]                     lane_realign_i,
    output sl_types#(CFG)::aligned_t                                         aligned_o,
    output sl_lane_status_t          [CFG.num_links-1:0]                     lane_status_o,
    output sl_evt_t                                                          evt_o
);

  localparam int unsigned CaptureLag = 4;  // strobe cycle to capture
  localparam int unsigned EvalLag = CaptureLag + 1;  // strobe cycle to buffer write
  localparam logic [CycleW-1:0] CheckLag = 2;  // buffer read to stamp check
  localparam logic [CycleW-1:0] CycAlignCheck = CycAlignRead + CheckLag;

  // Cycle of the slot that lies lag cycles before the given one
  function automatic logic [CycleW-1:0] cycle_before(input logic [CycleW-1:0] cycle,
                                                     input int unsigned lag);
    if (32'(cycle) >= lag) begin
      return cycle - CycleW'(lag);
    end
    return cycle + CycleW'(CFG.slot_cycles - lag);
  endfunction

  typedef struct packed {
    sl_tick_t tick;
    logic [AlignW-1:0] align;
    logic [SeqW-1:0] rd_seq;
    logic [CFG.hist_depth-1:0] sync_hist;
    logic link_reset;
  } timing_t;

  logic [2:0][$bits(timing_t)-1:0] timing_copies;
  timing_t timing;
  sl_tick_t tick;
  logic [CycleW-1:0] capture_cycle;
  logic [CycleW-1:0] eval_cycle;
  logic [1:0][StampW-1:0] rd_stamp_q;
  logic check;

  logic [CFG.num_links-1:0][LinkW-1:0] lane_word;
  logic [CFG.num_links-1:0] lane_down;
  logic [CFG.num_links-1:0] lane_err;
  logic [CFG.num_links-1:0] lane_corrected;
  logic [CFG.num_links-1:0] lane_lock_loss;
  logic [CFG.num_links-1:0] lane_mismatch;
  sl_evt_t evt_d;
  sl_evt_t evt_q;

  // INPUT VOTE
  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign timing_copies[k] = timing_t'{
            tick: tick_i[k],
            align: tcfg_i[k].align,
            rd_seq: rd_seq_i[k],
            sync_hist: sync_hist_i[k],
            link_reset: link_reset_i[k]
        };
  end

  // Copy mismatches of these inputs belong to the units that drive them.
  /* verilator lint_off PINCONNECTEMPTY */
  sl_voter #(
      .WIDTH($bits(timing_t))
  ) u_vote (
      .in_i      (timing_copies),
      .out_o     (timing),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign tick = timing.tick;

  // SLOT PHASES
  assign capture_cycle = cycle_before(tick.cyc, CaptureLag);
  assign eval_cycle = cycle_before(tick.cyc, EvalLag);
  assign check = tick.run && tick.cyc == CycAlignCheck;

  always_ff @(posedge clk_i) begin
    rd_stamp_q <= {rd_stamp_q[0], timing.rd_seq[HistAw+:StampW]};
  end

  // LANES
  for (genvar l = 0; l < CFG.num_links; l++) begin : g_lane
    sl_align_lane #(
        .CFG(CFG)
    ) u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .data_i         (link_data_i[l]),
        .valid_i        (link_valid_i[l]),
        .run_i          (tick.run),
        .cycle_i        (tick.cyc),
        .seq_i          (tick.seq),
        .rd_seq_i       (timing.rd_seq),
        .rd_stamp_i     (rd_stamp_q[1]),
        .capture_cycle_i(capture_cycle),
        .eval_cycle_i   (eval_cycle),
        .sync_hist_i    (timing.sync_hist),
        .align_i        (timing.align),
        .link_reset_i   (timing.link_reset),
        .enable_i       (lane_enable_i[l]),
        .realign_i      (lane_realign_i[l]),
        .word_o         (lane_word[l]),
        .down_o         (lane_down[l]),
        .err_o          (lane_err[l]),
        .corrected_o    (lane_corrected[l]),
        .status_o       (lane_status_o[l]),
        .lock_loss_o    (lane_lock_loss[l]),
        .mismatch_o     (lane_mismatch[l])
    );
  end

  // ALIGNED WORD
  always_ff @(posedge clk_i) begin
    if (check) begin
      aligned_o.word          <= lane_word;
      aligned_o.ctx           <= '0;
      aligned_o.ctx.tag       <= rd_xrec_i.bx;
      aligned_o.ctx.sync      <= rd_xrec_i.sync;
      aligned_o.ctx.orbit_err <= rd_xrec_i.orbit_err;
      aligned_o.ctx.lane_down <= |lane_down;
      aligned_o.ctx.lane_err  <= |lane_err;
    end
  end

  // EVENTS
  always_comb begin
    evt_d                  = '0;
    evt_d[EvTmrAlign]      = |lane_mismatch;
    evt_d[EvAlignEcc]      = check && |lane_corrected;
    evt_d[EvStampMismatch] = check && |lane_err;
    evt_d[EvLockLoss]      = |lane_lock_loss;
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
  localparam sl_evt_t OwnEvents = sl_evt_t'((1 << EvTmrAlign) | (1 << EvAlignEcc)
      | (1 << EvStampMismatch) | (1 << EvLockLoss));

  initial begin
    assert (CFG.seq_w == SeqW && CFG.bx_w == BxW && CFG.hist_depth == 2 ** HistAw
            && CFG.stamp_w == StampW)
    else $error("sl_link_align: timebase and stamp widths are fixed by the package");
  end

  a_own_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni[0]) (evt_o & ~OwnEvents) == '0);
  a_cycle_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    tick.run |-> tick.cyc < CycleW'(CFG.slot_cycles));
  a_ctx_unit_fields :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    check |=> aligned_o.ctx.zero_sum == 1'b0 && aligned_o.ctx.saturated == 1'b0
        && aligned_o.ctx.weight_err == 1'b0 && aligned_o.ctx.slot == '0
        && aligned_o.ctx.energy == '0);
`endif

endmodule
