// Drain lanes of the pixel block: acceptance, address reservation, input FIFOs and record counts.
module sl_px_hit_in
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type counts_t = sl_px_counts_t,
    parameter type mem_wr_t = sl_px_mem_wr_t
) (
    input logic clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input logic [2:0] rst_ni,
    input logic rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input sl_px_tick_t [2:0] tick_i,
    input sl_px_rcfg_t [2:0] rcfg_i,
    input sl_px_cmd_t [2:0] cmd_i,
    input sl_px_close_t [2:0] close_i,
    input logic [2:0][NumGroups-1:0][PtrW-1:0] free_i,
    input logic [CFG.num_groups-1:0] hit_valid_i,
    input logic [CFG.num_groups-1:0][HitW-1:0] hit_data_i,
    output logic [CFG.num_groups-1:0] hit_ready_o,
    output counts_t counts_o,
    output mem_wr_t [CFG.num_groups-1:0] mem_wr_o,
    output logic [CounterW-1:0] discard_o,  // records discarded by a RESYNC
    output sl_px_evt_t evt_o
);

  localparam int unsigned Groups = CFG.num_groups;
  localparam sl_px_evt_t OwnEvents = (sl_px_evt_t'({Groups{1'b1}}) << EvLate) |
      (sl_px_evt_t'({Groups{1'b1}}) << EvOrder) | (sl_px_evt_t'({Groups{1'b1}}) << EvFull) |
      (sl_px_evt_t'(1) << EvBufSingle) | (sl_px_evt_t'(1) << EvBufDouble) |
      (sl_px_evt_t'(1) << EvTmrHitIn);

  logic [Groups-1:0][PtrW-1:0] held;
  logic [Groups-1:0] late;
  logic [Groups-1:0] order;
  logic [Groups-1:0] full;
  logic [Groups-1:0] single;
  logic [Groups-1:0] double;
  logic [Groups-1:0] mismatch;
  logic counting;
  logic release_mismatch;
  sl_px_evt_t evt_d;
  sl_px_evt_t evt_q;

  // LANES
  for (genvar g = 0; g < Groups; g++) begin : g_lane
    logic [2:0][PtrW-1:0] free;

    for (genvar k = 0; k < 3; k++) begin : g_free
      assign free[k] = free_i[k][g];
    end

    sl_px_hit_lane #(
        .CFG     (CFG),
        .GROUP   (g),
        .mem_wr_t(mem_wr_t)
    ) u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rst_vote_ni(rst_vote_ni),
        .tick_i     (tick_i),
        .rcfg_i     (rcfg_i),
        .cmd_i      (cmd_i),
        .close_i    (close_i),
        .free_i     (free),
        .hit_valid_i(hit_valid_i[g]),
        .hit_data_i (hit_data_i[g]),
        .hit_ready_o(hit_ready_o[g]),
        .count_o    (counts_o.count[g]),
        .lost_o     (counts_o.lost[g]),
        .bad_o      (counts_o.bad[g]),
        .mem_wr_o   (mem_wr_o[g]),
        .held_o     (held[g]),
        .late_o     (late[g]),
        .order_o    (order[g]),
        .full_o     (full[g]),
        .single_o   (single[g]),
        .double_o   (double[g]),
        .mismatch_o (mismatch[g])
    );
  end

  // DISCARDED RECORDS
  // The lanes' numbers are taken in cycle 0 of the RESYNC crossing, before
  // the pointers restart, and their sum is added to the counter two cycles
  // later.
  localparam int unsigned HeldSumW = PtrW + $clog2(CFG.num_groups);

  logic [2:0] resync_copies;
  logic resync;
  /* verilator lint_off UNUSEDSIGNAL */
  logic resync_mismatch;  // counted by the sender
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Groups-1:0][PtrW-1:0] held_q;
  logic held_valid_q;
  logic [HeldSumW-1:0] held_sum;
  logic [CounterW-1:0] discard_q;

  for (genvar k = 0; k < 3; k++) begin : g_resync
    assign resync_copies[k] = cmd_i[k].resync;
  end

  sl_voter #(
      .WIDTH(1)
  ) u_resync_vote (
      .in_i      (resync_copies),
      .out_o     (resync),
      .mismatch_o(resync_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (resync) begin
      held_q <= held;
    end
  end

  always_comb begin
    held_sum = '0;
    for (int g = 0; g < Groups; g++) begin
      held_sum = held_sum + HeldSumW'(held_q[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      held_valid_q <= 1'b0;
      discard_q <= '0;
    end else begin
      held_valid_q <= resync;
      discard_q <= held_valid_q ? CounterW'(held_sum) : '0;
    end
  end

  assign discard_o = discard_q;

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
    for (int g = 0; g < Groups; g++) begin
      evt_d[EvLate+g]  = late[g];
      evt_d[EvOrder+g] = order[g];
      evt_d[EvFull+g]  = full[g];
    end
    evt_d[EvBufSingle] = |single;
    evt_d[EvBufDouble] = |double;
    evt_d[EvTmrHitIn]  = counting && (|mismatch || release_mismatch);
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
  initial begin
    assert (CFG.num_groups == NumGroups && HeldSumW <= CounterW)
    else $error("sl_px_hit_in: the lanes follow the package widths");
  end

  a_evt_own_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) (evt_o & ~OwnEvents) == '0);
  a_discard_once :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) discard_o != '0 |=> discard_o == '0);
`endif

endmodule
