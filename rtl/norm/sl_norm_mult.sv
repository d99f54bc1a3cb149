// Unsigned multiplier in two stages, compression then carry-propagate add.
module sl_norm_mult #(
    parameter int unsigned A_W = 14,
    parameter int unsigned B_W = 5,
    localparam int unsigned ProductW = A_W + B_W
) (
    input  logic                clk_i,
    input  logic [     A_W-1:0] multiplicand_i,
    input  logic [     B_W-1:0] multiplier_i,
    output logic [ProductW-1:0] product_o
);

  logic [     B_W-1:0][ProductW-1:0] partial;
  logic [         1:0][ProductW-1:0] compressed;
  logic [         1:0][ProductW-1:0] compressed_q;
  logic [ProductW-1:0]               product_q;

  // PARTIAL PRODUCTS
  for (genvar b = 0; b < B_W; b++) begin : g_partial
    assign partial[b] = multiplier_i[b] ? ProductW'(multiplicand_i) << b : '0;
  end

  // COMPRESSION
  sl_csa_tree #(
      .NUM_IN (B_W),
      .NUM_OUT(2),
      .WIDTH  (ProductW)
  ) u_tree (
      .rows_i(partial),
      .rows_o(compressed)
  );

  always_ff @(posedge clk_i) begin
    compressed_q <= compressed;
  end

  // CARRY-PROPAGATE ADD
  always_ff @(posedge clk_i) begin
    product_q <= compressed_q[0] + compressed_q[1];
  end

  assign product_o = product_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0][ProductW-1:0] expected_q;

  always_ff @(posedge clk_i) begin
    expected_q[0] <= ProductW'(multiplicand_i) * ProductW'(multiplier_i);
    expected_q[1] <= expected_q[0];
  end

  // Skip the check while the reference holds unknown operands.
  logic expected_known;

  assign expected_known = !$isunknown(expected_q[1]);

  a_product :
  assert property (@(posedge clk_i) (1'b1 ##2 expected_known) |-> product_o == expected_q[1]);
`endif

endmodule
