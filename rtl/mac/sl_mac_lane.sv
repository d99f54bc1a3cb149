// One multiplier lane with operand and product registers.
module sl_mac_lane
  import sl_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      conv_i,       // convolution cycle
    input  logic        [   ActW-1:0] conv_act_i,
    input  logic        [   ActW-1:0] dense_act_i,
    input  logic signed [WeightW-1:0] weight_i,
    output logic signed [  ProdW-1:0] prod_o
);

  logic [ActW-1:0] act_q;
  logic signed [WeightW-1:0] weight_q;
  logic signed [ProdW-1:0] act_wide;
  logic signed [ProdW-1:0] weight_wide;
  logic signed [ProdW-1:0] prod_q;

  // OPERANDS
  always_ff @(posedge clk_i) begin
    act_q <= conv_i ? conv_act_i : dense_act_i;
    weight_q <= weight_i;
  end

  // PRODUCT
  // The unsigned 8-bit activation times a signed 6-bit weight lies in
  // [-8160, 7905], so the truncated 14-bit product is exact.
  assign act_wide = ProdW'(act_q);
  assign weight_wide = ProdW'(weight_q);

  always_ff @(posedge clk_i) begin
    prod_q <= act_wide * weight_wide;
  end

  assign prod_o = prod_q;

endmodule
