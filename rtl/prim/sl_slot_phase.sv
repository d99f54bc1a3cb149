// Triplicated search for the slot phase from the bunch-crossing marker.
module sl_slot_phase #(
    parameter  int unsigned SLOT_CYCLES = 11,                  // clock cycles per crossing
    localparam int unsigned CycleW      = $clog2(SLOT_CYCLES)
) (
    input  logic                          clk_i,
    input  logic [       2:0]             rst_ni,
    input  logic                          bx_marker_i,
    output logic                          run_o,
    output logic                          run_next_o,
    output logic [CycleW-1:0]             cyc_o,
    output logic                          first_slot_o,   // marker cycle that starts the first slot
    output logic                          boundary_o,     // last cycle of a running crossing
    output logic [       2:0]             run_copies_o,
    output logic [       2:0][CycleW-1:0] cyc_copies_o,
    output logic                          phase_error_o,
    output logic                          mismatch_o
);

  localparam logic [CycleW-1:0] LastCyc = CycleW'(SLOT_CYCLES - 1);

  typedef struct packed {
    logic              run;
    logic              armed;  // a marker was seen exactly cyc cycles ago
    logic [CycleW-1:0] cyc;
  } phase_t;

  logic [2:0][$bits(phase_t)-1:0] phase_copies;
  phase_t phase_q;
  phase_t phase_d;
  logic first_slot;
  logic boundary;

  // SLOT PHASE
  // Before the first slot the cycle counter restarts on every marker, so a
  // marker that finds it back at 0 with armed set is exactly one slot late.
  assign first_slot = !phase_q.run && phase_q.armed && phase_q.cyc == '0 && bx_marker_i;
  assign boundary   = phase_q.run && phase_q.cyc >= LastCyc;

  always_comb begin
    phase_d = phase_q;
    phase_d.cyc = (phase_q.cyc >= LastCyc) ? '0 : phase_q.cyc + 1'b1;
    if (!phase_q.run) begin
      if (bx_marker_i) begin
        phase_d.cyc   = CycleW'(1);
        phase_d.armed = 1'b1;
        phase_d.run   = first_slot;
      end else if (phase_q.cyc == '0) begin
        phase_d.armed = 1'b0;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(phase_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: phase_d}),
      .q_o       (phase_q),
      .copies_o  (phase_copies),
      .mismatch_o(mismatch_o)
  );

  // OUTPUTS
  for (genvar k = 0; k < 3; k++) begin : g_copy
    // The marker flag stays inside.
    /* verilator lint_off UNUSEDSIGNAL */
    phase_t phase_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign phase_k = phase_t'(phase_copies[k]);
    assign run_copies_o[k] = phase_k.run;
    assign cyc_copies_o[k] = phase_k.cyc;
  end

  assign run_o = phase_q.run;
  assign run_next_o = phase_d.run;
  assign cyc_o = phase_q.cyc;
  assign first_slot_o = first_slot;
  assign boundary_o = boundary;
  assign phase_error_o = phase_q.run && bx_marker_i && phase_q.cyc != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A slot of a power of two cycles fills the counter.
  if (SLOT_CYCLES < 2 ** CycleW) begin : g_cyc_range
    a_cyc_range :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) phase_q.cyc <= LastCyc);
  end

  a_run_holds :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) phase_q.run |=> phase_q.run);
  a_cyc_wrap :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    boundary |=> phase_q.run && phase_q.cyc == '0);
`endif

endmodule
