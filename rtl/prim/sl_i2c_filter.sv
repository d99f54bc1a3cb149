// Spike filter for one I2C line, triplicated with voter feedback.
module sl_i2c_filter #(
    parameter int unsigned STABLE = 24,  // cycles a new level must hold
    parameter int unsigned SKEW   = 0    // extra input delay in cycles
) (
    input  logic       clk_i,
    input  logic [2:0] rst_ni,
    input  logic       line_i,
    output logic       level_o,
    output logic       rise_o,
    output logic       fall_o,
    output logic       mismatch_o
);

  localparam int unsigned CountW = $clog2(STABLE);

  typedef struct packed {
    logic level;
    logic [CountW-1:0] count;  // cycles the input has differed from level
  } filter_t;

  localparam filter_t FilterReset = '{level: 1'b1, count: '0};

  logic line;
  filter_t state_q;
  filter_t state_d;

  // INPUT SKEW
  // The skew stages sit in front of the filter, so a flip in one of them is
  // just another short pulse and needs no protection.
  if (SKEW == 0) begin : g_no_skew
    assign line = line_i;
  end else begin : g_skew
    logic [SKEW-1:0] skew_q;

    always_ff @(posedge clk_i) begin
      skew_q <= SKEW'({skew_q, line_i});
    end

    assign line = skew_q[SKEW-1];
  end

  // NEXT STATE
  always_comb begin
    state_d = state_q;
    if (line == state_q.level) begin
      state_d.count = '0;
    end else if (state_q.count == CountW'(STABLE - 1)) begin
      state_d.level = line;
      state_d.count = '0;
    end else begin
      state_d.count = state_q.count + 1'b1;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      ($bits(filter_t)),
      .RESET_VALUE(FilterReset)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{state_d}}),
      .q_o       (state_q),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign level_o = state_q.level;
  assign rise_o  = state_d.level && !state_q.level;
  assign fall_o  = !state_d.level && state_q.level;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (STABLE >= 2)
    else $error("sl_i2c_filter: STABLE must be at least 2");
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) 32'(state_q.count) < STABLE);
  a_edge_exclusive :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !(rise_o && fall_o));
`endif

endmodule
