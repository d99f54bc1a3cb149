// Triplicated lock state of one input lane.
module sl_align_lock
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned RotW = $clog2(LinkW),
    localparam int unsigned DelayW = $clog2(CFG.hist_depth)
) (
    input logic clk_i,
    input logic [2:0] rst_ni,
    input logic run_i,
    input logic [CycleW-1:0] cycle_i,
    input logic [SeqW-1:0] seq_i,
    input logic [SeqW-1:0] rd_seq_i,
    input logic [CycleW-1:0] capture_cycle_i,  // strobe cycle of a capture now
    input logic [CycleW-1:0] eval_cycle_i,  // strobe cycle of the capture before
    input logic [CFG.hist_depth-1:0] sync_hist_i,
    input logic [AlignW-1:0] align_i,
    input logic link_reset_i,
    input logic enable_i,
    input logic realign_i,
    input logic valid_i,  // strobe pin in this cycle
    input logic strobe_i,  // strobe of capture_cycle_i
    input logic eval_i,  // a word was captured in the cycle before
    input logic hit_i,
    input logic [RotW-1:0] hit_rotation_i,
    input logic sync_ok_i,  // rotated word is SYNC
    output logic capture_o,
    output logic write_o,
    output logic [RotW-1:0] rotation_o,
    output logic [DelayW-1:0] delay_o,
    output logic usable_o,
    output sl_lane_status_t status_o,
    output logic lock_loss_o,
    output logic mismatch_o
);

  localparam int unsigned SettleCrossings = CFG.hist_depth;
  localparam logic [CycleW-1:0] LastCycle = CycleW'(CFG.slot_cycles - 1);

  typedef struct packed {
    logic              leaving;      // dropping once the capture pipeline has drained
    logic              locked;
    logic              candidate;
    logic              refused;
    logic              sync_miss;
    logic              strobe_miss;
    logic              fault_seen;   // strobe missing or off the locked cycle in this crossing
    logic              settled;
    logic [RotW-1:0]   rotation;
    logic [DelayW-1:0] delay;
    logic [CycleW-1:0] cycle;
    logic [SeqW-1:0]   lock_seq;     // sender crossing of the locking SYNC
  } lock_state_t;

  lock_state_t state_q;
  lock_state_t state_d;

  logic [DelayW-1:0] sight_delay;
  logic sighting;
  logic repeat_seen;
  logic expire;
  logic locked_eval;
  logic strobe_check;
  logic crossing_fault;
  logic strobe_fault;
  logic strobe_drop;
  logic sync_due;
  logic sync_fault;
  logic sync_drop;
  logic align_drop;
  logic command_drop;
  logic leave;
  logic [SeqW-1:0] lock_age;
  logic [SeqW-1:0] read_distance;

  // SIGHTING
  // The most recent SYNC crossing sets the delay, so the lowest set bit wins.
  always_comb begin
    sight_delay = '0;
    for (int i = CFG.hist_depth - 1; i >= 0; i--) begin
      if (sync_hist_i[i]) begin
        sight_delay = DelayW'(unsigned'(i));
      end
    end
  end

  assign sighting = run_i && !state_q.locked && eval_i && hit_i && |sync_hist_i;

  assign repeat_seen = sighting && state_q.candidate
      && state_q.rotation == hit_rotation_i
      && state_q.delay == sight_delay
      && state_q.cycle == eval_cycle_i;

  assign expire = run_i && !state_q.locked && state_q.candidate && !sighting
      && eval_cycle_i == state_q.cycle && sync_hist_i[state_q.delay];

  // LOCKED CHECKS
  assign locked_eval = state_q.locked && eval_i && eval_cycle_i == state_q.cycle;

  // The strobe is judged at the pin, so that a lane dropped in the last cycle of
  // a crossing is already down at the aligned read in cycle 0 of the next one.
  assign crossing_fault = state_q.fault_seen || (cycle_i == state_q.cycle ? !valid_i : valid_i);
  assign strobe_check = run_i && state_q.locked && cycle_i == LastCycle;
  assign strobe_fault = strobe_check && crossing_fault;

  assign sync_due = run_i && locked_eval && sync_hist_i[state_q.delay];
  assign sync_fault = sync_due && !sync_ok_i;

  // DROP CONDITIONS
  // A strobe loss or LINK_RESET in the last cycle of a crossing only marks the
  // lane as leaving. Strobes of that crossing are still in the capture pipeline
  // and are handled in the old state, and the drop follows the last of them.
  assign command_drop = realign_i || !enable_i;
  assign strobe_drop = strobe_fault && state_q.strobe_miss;
  assign sync_drop = sync_fault && state_q.sync_miss;
  assign align_drop = state_q.locked && align_i <= state_q.delay;
  assign leave = run_i && state_q.leaving && eval_cycle_i == LastCycle;

  // SETTLING
  assign lock_age = seq_i - state_q.lock_seq - SeqW'(state_q.delay);
  assign read_distance = rd_seq_i - state_q.lock_seq;

  // NEXT STATE
  always_comb begin
    state_d = state_q;

    if (state_q.locked && run_i) begin
      if (strobe_check) begin
        state_d.fault_seen  = 1'b0;
        state_d.strobe_miss = strobe_fault;
      end else begin
        state_d.fault_seen = crossing_fault;
      end
      if (sync_due) begin
        state_d.sync_miss = sync_fault;
      end
      if (lock_age >= SeqW'(SettleCrossings)) begin
        state_d.settled = 1'b1;
      end
    end

    if (repeat_seen) begin
      if (sight_delay < align_i) begin
        state_d.locked      = 1'b1;
        state_d.candidate   = 1'b0;
        state_d.refused     = 1'b0;
        state_d.sync_miss   = 1'b0;
        state_d.strobe_miss = 1'b0;
        state_d.fault_seen  = 1'b0;
        state_d.settled     = 1'b0;
        state_d.lock_seq    = seq_i - SeqW'(sight_delay);
      end else begin
        state_d.refused = 1'b1;
      end
    end else if (sighting) begin
      state_d.candidate = 1'b1;
      state_d.rotation  = hit_rotation_i;
      state_d.delay     = sight_delay;
      state_d.cycle     = eval_cycle_i;
    end else if (expire) begin
      state_d.candidate = 1'b0;
    end

    if (strobe_drop || link_reset_i) begin
      state_d.leaving = 1'b1;
    end

    if (sync_drop || align_drop || command_drop || leave) begin
      state_d.locked      = 1'b0;
      state_d.candidate   = 1'b0;
      state_d.sync_miss   = 1'b0;
      state_d.strobe_miss = 1'b0;
      state_d.fault_seen  = 1'b0;
      state_d.settled     = 1'b0;
      state_d.leaving     = 1'b0;
    end
    if (align_drop) begin
      state_d.refused = 1'b1;
    end
    if (command_drop || link_reset_i) begin
      state_d.refused = 1'b0;
    end
  end

  // STATE
  // Only the majority of the copies is used here.
  /* verilator lint_off PINCONNECTEMPTY */
  sl_tmr_reg #(
      .WIDTH($bits(lock_state_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: state_d}),
      .q_o       (state_q),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUTS
  assign capture_o = run_i && enable_i && (state_q.locked ? capture_cycle_i == state_q.cycle : strobe_i);
  assign write_o = locked_eval;
  assign rotation_o = state_q.rotation;
  assign delay_o = state_q.delay;
  assign usable_o = enable_i && state_q.locked && !state_q.leaving && !align_drop
      && (state_q.settled || (read_distance != '0 && !read_distance[SeqW-1]));
  assign lock_loss_o = state_q.locked && !state_q.leaving && (strobe_drop || sync_drop)
      && !command_drop;

  assign status_o = '{
          locked: state_q.locked && !state_q.leaving,
          refused: state_q.refused,
          delay: state_q.delay,
          rotation: state_q.rotation,
          strobe_cycle: state_q.cycle
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_delay_below_align :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    state_q.locked && align_i <= state_q.delay |=> !state_q.locked);
  a_disabled_unlocked :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !enable_i |=> !state_q.locked);
  a_cycle_in_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    state_q.locked || state_q.candidate |-> state_q.cycle < CycleW'(CFG.slot_cycles));
  a_lock_from_candidate :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $rose(
      state_q.locked
  ) |-> $past(
      state_q.candidate
  ));
  a_write_locked :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) write_o |-> state_q.locked);
  a_leaving_down :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) state_q.leaving |-> !usable_o);
`endif

endmodule
