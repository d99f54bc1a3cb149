// Channel code to a 5-bit mantissa and a binary exponent.
module sl_norm_decode
  import sl_pkg::*;
#(
    localparam int unsigned FieldW = ChanW / 2,
    localparam int unsigned MantissaW = FieldW + 1,
    localparam int unsigned ExponentW = FieldW + 1
) (
    input  logic [    ChanW-1:0] code_i,
    output logic [MantissaW-1:0] mantissa_o,  // u, the value is u * 2^h
    output logic [ExponentW-1:0] exponent_o   // h
);

  localparam logic [ExponentW-1:0] ExponentBias = 2;
  localparam logic [ExponentW-1:0] ExponentZero = 3;

  logic [FieldW-1:0] code_exponent;
  logic [FieldW-1:0] code_mantissa;

  assign code_exponent = code_i[ChanW-1:FieldW];
  assign code_mantissa = code_i[FieldW-1:0];

  // Codes with E = 0 and E = 1 share h = 3, the first without the leading one.
  always_comb begin
    if (code_exponent == '0) begin
      mantissa_o = {1'b0, code_mantissa};
      exponent_o = ExponentZero;
    end else begin
      mantissa_o = {1'b1, code_mantissa};
      exponent_o = ExponentW'(code_exponent) + ExponentBias;
    end
  end

endmodule
