// Rounded right shift of a feature product with saturation at full scale.
module sl_norm_clamp #(
    parameter int unsigned PRODUCT_W = 19,
    parameter int unsigned AMOUNT_W = 5,
    parameter int unsigned FEAT_W = 8
) (
    input  logic [PRODUCT_W-1:0] product_i,
    input  logic                 left_i,     // n <= 0
    input  logic [ AMOUNT_W-1:0] drop_i,     // n - 1 for n >= 1, at most PRODUCT_W
    output logic [   FEAT_W-1:0] feature_o
);

  localparam int unsigned HalfW = FEAT_W + 1;  // feature and the bit below it

  logic [PRODUCT_W-1:0] kept;
  logic [   FEAT_W-1:0] rounded;
  logic                 saturate;

  // ROUNDING
  // The product is shifted by n - 1 and the bit below the feature LSB is
  // added back, which equals adding 2^(n-1) before the full shift.
  assign kept = product_i >> drop_i;
  assign rounded = kept[HalfW-1:1] + FEAT_W'(kept[0]);

  // SATURATION
  // A nonzero product is at least the smallest reciprocal (8,193), so every
  // left shift saturates and the product is not shifted at all for n <= 0.
  always_comb begin
    if (left_i) begin
      saturate = |product_i;
    end else begin
      saturate = |kept[PRODUCT_W-1:HalfW] || &kept[HalfW-1:0];
    end
  end

  assign feature_o = saturate ? '1 : rounded;

endmodule
