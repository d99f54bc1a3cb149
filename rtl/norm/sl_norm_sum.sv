// Sum of the decoded channels, three pipeline stages.
module sl_norm_sum
  import sl_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = NumChannels,
    parameter int unsigned MID_ROWS = 7  // rows kept between the two compression stages
) (
    input  logic                               clk_i,
    input  logic [NUM_CHANNELS-1:0][ChanW-1:0] code_i,
    output logic [        SumW-1:0]            sum_o
);

  localparam int unsigned MantissaW = ChanW / 2 + 1;
  localparam int unsigned ExponentW = ChanW / 2 + 1;

  logic [NUM_CHANNELS-1:0][MantissaW-1:0] mantissa;
  logic [NUM_CHANNELS-1:0][ExponentW-1:0] exponent;
  logic [NUM_CHANNELS-1:0][   ValueW-1:0] value;
  logic [NUM_CHANNELS-1:0][     SumW-1:0] widened;
  logic [    MID_ROWS-1:0][     SumW-1:0] tree;
  logic [    MID_ROWS-1:0][     SumW-1:0] tree_q;
  logic [             1:0][     SumW-1:0] carry_save;
  logic [             1:0][     SumW-1:0] carry_save_q;
  logic [        SumW-1:0]                sum_q;

  // DECODE
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_decode
    sl_norm_decode u_decode (
        .code_i    (code_i[c]),
        .mantissa_o(mantissa[c]),
        .exponent_o(exponent[c])
    );

    assign value[c]   = ValueW'(mantissa[c]) << exponent[c];
    assign widened[c] = SumW'(value[c]);
  end

  // FIRST COMPRESSION
  sl_csa_tree #(
      .NUM_IN (NUM_CHANNELS),
      .NUM_OUT(MID_ROWS),
      .WIDTH  (SumW)
  ) u_tree_first (
      .rows_i(widened),
      .rows_o(tree)
  );

  always_ff @(posedge clk_i) begin
    tree_q <= tree;
  end

  // SECOND COMPRESSION
  sl_csa_tree #(
      .NUM_IN (MID_ROWS),
      .NUM_OUT(2),
      .WIDTH  (SumW)
  ) u_tree_second (
      .rows_i(tree_q),
      .rows_o(carry_save)
  );

  always_ff @(posedge clk_i) begin
    carry_save_q <= carry_save;
  end

  // CARRY-PROPAGATE ADD
  always_ff @(posedge clk_i) begin
    sum_q <= carry_save_q[0] + carry_save_q[1];
  end

  assign sum_o = sum_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic [SumW-1:0] total(input logic [NUM_CHANNELS-1:0][SumW-1:0] rows);
    logic [SumW-1:0] accumulated;
    accumulated = '0;
    for (int unsigned i = 0; i < NUM_CHANNELS; i++) begin
      accumulated += rows[i];
    end
    return accumulated;
  endfunction

  logic [2:0][SumW-1:0] expected_q;

  always_ff @(posedge clk_i) begin
    expected_q[0]   <= total(widened);
    expected_q[2:1] <= expected_q[1:0];
  end

  // Skip the check while the reference holds unknown codes.
  logic expected_known;

  assign expected_known = !$isunknown(expected_q[2]);

  a_sum :
  assert property (@(posedge clk_i) (1'b1 ##3 expected_known) |-> sum_q == expected_q[2]);
`endif

endmodule
