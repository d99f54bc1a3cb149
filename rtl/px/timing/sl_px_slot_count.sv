// Slot phase search, crossing counters and the command pulses of the pixel block.
module sl_px_slot_count
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG
) (
    input logic clk_i,
    input logic [2:0] rst_ni,
    input logic bx_marker_i,
    input logic orbit_start_i,  // decoded in the last cycle
    input logic counter_reset_i,
    input logic trigger_i,
    input logic resync_i,
    input logic [BxW-1:0] orbit_len_i,  // active N
    input logic [LatencyW-1:0] latency_i,  // active L
    output sl_px_tick_t [2:0] tick_o,
    output sl_px_cmd_t [2:0] cmd_o,
    output sl_px_trig_t [2:0] trig_o,
    output logic [2:0][TsW-1:0] seq_copies_o,
    output logic [2:0][SinceW-1:0] since_copies_o,
    output logic run_o,
    output logic [CycleW-1:0] cyc_o,
    output logic boundary_o,  // last cycle of a running crossing
    output logic [TsW-1:0] seq_o,
    output logic [TsW-1:0] ts_o,  // crossing mod 512, 511 before the slot
    output logic [SinceW-1:0] since_o,
    output logic [BxW-1:0] bx_o,
    output logic [OrbitW-1:0] orbit_o,
    output logic [EventW-1:0] event_o,  // number of the next trigger
    output logic orbit_error_o,
    output logic phase_error_o,
    output logic mismatch_o
);

  localparam logic [CycleW-1:0] LastCyc = CycleW'(CFG.slot_cycles - 1);
  localparam logic [SinceW-1:0] SinceMax = '1;

  typedef struct packed {
    logic [TsW-1:0]    seq;
    logic [SinceW-1:0] since;
    logic [BxW-1:0]    bx;
    logic [OrbitW-1:0] orbit;
    logic [EventW-1:0] number;
  } xing_t;

  typedef struct packed {
    sl_px_cmd_t  cmd;
    sl_px_trig_t trig;
  } pulse_t;

  logic [2:0][$bits(xing_t)-1:0] xing_copies;
  logic [2:0][$bits(pulse_t)-1:0] pulse_copies;
  logic run;
  logic run_next;
  logic [CycleW-1:0] cyc;
  logic [2:0] run_copies;
  logic [2:0][CycleW-1:0] cyc_copies;
  logic phase_mismatch;
  xing_t xing_q;
  xing_t xing_d;
  logic xing_mismatch;
  pulse_t pulse_q;
  pulse_t pulse_d;
  logic pulse_mismatch;
  logic [TsW-1:0] ts_d;
  logic [TsW-1:0] ts_q;
  logic ts_mismatch;

  logic boundary;
  logic [BxW-1:0] bx_last;
  logic orbit_wrap;
  logic [BxW-1:0] bx_next;

  // SLOT PHASE
  /* verilator lint_off PINCONNECTEMPTY */
  // No history is written in the marker cycle of the first slot here.
  sl_slot_phase #(
      .SLOT_CYCLES(CFG.slot_cycles)
  ) u_phase (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bx_marker_i  (bx_marker_i),
      .run_o        (run),
      .run_next_o   (run_next),
      .cyc_o        (cyc),
      .first_slot_o (),
      .boundary_o   (boundary),
      .run_copies_o (run_copies),
      .cyc_copies_o (cyc_copies),
      .phase_error_o(phase_error_o),
      .mismatch_o   (phase_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CROSSING COUNTERS
  assign bx_last = orbit_len_i - 1'b1;
  assign orbit_wrap = orbit_start_i || xing_q.bx >= bx_last;
  assign bx_next = orbit_wrap ? '0 : xing_q.bx + 1'b1;

  always_comb begin
    xing_d = xing_q;
    if (!run) begin
      xing_d = '0;
    end else if (boundary) begin
      xing_d.seq = xing_q.seq + 1'b1;
      if (resync_i) begin
        xing_d.since = '0;
      end else if (xing_q.since != SinceMax) begin
        xing_d.since = xing_q.since + 1'b1;
      end
      xing_d.bx = bx_next;
      if (counter_reset_i) begin
        xing_d.orbit = '0;
      end else if (orbit_wrap && xing_q.bx != '0) begin
        xing_d.orbit = xing_q.orbit + 1'b1;
      end
      if (counter_reset_i || resync_i) begin
        xing_d.number = '0;
      end else if (trigger_i) begin
        xing_d.number = xing_q.number + 1'b1;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(xing_t))
  ) u_xing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: xing_d}),
      .q_o       (xing_q),
      .copies_o  (xing_copies),
      .mismatch_o(xing_mismatch)
  );

  // COMMAND PULSES
  // Held for cycle 0 of the crossing after the decode.
  always_comb begin
    pulse_d = '0;
    if (boundary) begin
      pulse_d.cmd.resync = resync_i;
      pulse_d.cmd.counter_reset = counter_reset_i;
      if (trigger_i) begin
        pulse_d.trig.valid = 1'b1;
        pulse_d.trig.crossing = xing_q.seq - TsW'(latency_i);
        pulse_d.trig.number = xing_q.number;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(pulse_t))
  ) u_pulse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: pulse_d}),
      .q_o       (pulse_q),
      .copies_o  (pulse_copies),
      .mismatch_o(pulse_mismatch)
  );

  // TIMESTAMP FOR THE MATRIX
  // A hit latched before the first slot carries 511 and is late in every
  // crossing, so ts leaves 511 only with the slot running.
  assign ts_d = run_next ? xing_d.seq : '1;

  /* verilator lint_off PINCONNECTEMPTY */
  // The port takes the majority.
  sl_tmr_reg #(
      .WIDTH      (TsW),
      .RESET_VALUE('1)
  ) u_ts (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: ts_d}),
      .q_o       (ts_q),
      .copies_o  (),
      .mismatch_o(ts_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUTS
  for (genvar k = 0; k < 3; k++) begin : g_copy
    // Only the fields that other units see per copy are read from the copies.
    /* verilator lint_off UNUSEDSIGNAL */
    xing_t  xing_k;
    /* verilator lint_on UNUSEDSIGNAL */
    pulse_t pulse_k;

    assign xing_k = xing_t'(xing_copies[k]);
    assign pulse_k = pulse_t'(pulse_copies[k]);
    assign tick_o[k] = '{
            running: run_copies[k],
            cyc: cyc_copies[k],
            seq: xing_k.seq,
            since: xing_k.since
        };
    assign cmd_o[k] = pulse_k.cmd;
    assign trig_o[k] = pulse_k.trig;
    assign seq_copies_o[k] = xing_k.seq;
    assign since_copies_o[k] = xing_k.since;
  end

  assign run_o = run;
  assign cyc_o = cyc;
  assign boundary_o = boundary;
  assign seq_o = xing_q.seq;
  assign since_o = xing_q.since;
  assign bx_o = xing_q.bx;
  assign orbit_o = xing_q.orbit;
  assign event_o = xing_q.number;
  assign orbit_error_o = boundary && orbit_start_i && xing_q.bx != bx_last;
  assign ts_o = ts_q;
  assign mismatch_o = phase_mismatch || xing_mismatch || pulse_mismatch || ts_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CFG.slot_cycles == 2 ** CycleW && CycFcmdDecode == LastCyc)
    else $error("sl_px_slot_count: the decode must sit in the last cycle of the slot");
  end

  a_bx_label :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) xing_q.bx != SkipBx);
  a_bx_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $stable(
      orbit_len_i
  ) [* 16] |-> xing_q.bx <= bx_last);
  a_pulse_c0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    pulse_q != '0 |-> run && cyc == '0);
  a_since_start :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    pulse_q.cmd.resync |-> xing_q.since == '0);
  a_seq_step :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) boundary |=> xing_q.seq == $past(
      xing_q.seq
  ) + 1'b1);
  a_ts_seq :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    run && cyc != '0 |-> ts_q == xing_q.seq);
  a_seq_hold :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) run && !boundary |=> $stable(
      xing_q
  ));
`endif

endmodule
