// Feature shift with saturation at full scale.
module sl_norm_clamp #(
    parameter int unsigned PRODUCT_W = 31,
    parameter int unsigned AMOUNT_W = 6,
    parameter int unsigned HEADROOM = 7,
    parameter int unsigned FEAT_W = 8
) (
    input  logic [PRODUCT_W-1:0] product_i,
    input  logic [ AMOUNT_W-1:0] shift_i,     // right shift of the product padded by HEADROOM zeros
    input  logic [PRODUCT_W-1:0] overflow_i,  // product bits that reach full scale
    output logic [   FEAT_W-1:0] feature_o
);

  localparam int unsigned PaddedW = PRODUCT_W + HEADROOM;

  logic [PaddedW-1:0] padded;
  logic [ FEAT_W-1:0] shifted;
  logic               saturate;

  assign padded = {product_i, HEADROOM'(0)};
  assign shifted = FEAT_W'(padded >> shift_i);
  assign saturate = |(product_i & overflow_i);
  assign feature_o = saturate ? '1 : shifted;

endmodule
