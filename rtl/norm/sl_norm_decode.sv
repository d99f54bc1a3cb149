// Channel code to decoded value.
module sl_norm_decode
  import sl_pkg::*;
(
    input  logic [ ChanW-1:0] code_i,
    output logic [ValueW-1:0] value_o
);

  localparam int unsigned FieldW = ChanW / 2;
  localparam int unsigned AmountW = FieldW + 1;
  localparam logic [AmountW-1:0] ExponentBias = 2;

  logic [ FieldW-1:0] exponent;
  logic [ FieldW-1:0] mantissa;
  logic [AmountW-1:0] amount;

  assign exponent = code_i[ChanW-1:FieldW];
  assign mantissa = code_i[FieldW-1:0];

  // The shift amount is one bit wider than the exponent because exponents 14
  // and 15 shift by 16 and 17.
  assign amount   = AmountW'(exponent) + ExponentBias;

  always_comb begin
    if (exponent == '0) begin
      value_o = ValueW'({mantissa, 3'b000});
    end else begin
      value_o = ValueW'({1'b1, mantissa}) << amount;
    end
  end

endmodule
