// Bitwise majority of three copies.
module sl_voter #(
    parameter int unsigned WIDTH = 1
) (
    input  logic [      2:0][WIDTH-1:0] in_i,
    output logic [WIDTH-1:0]            out_o,
    output logic                        mismatch_o
);

  assign out_o = (in_i[0] & in_i[1]) | (in_i[1] & in_i[2]) | (in_i[0] & in_i[2]);
  assign mismatch_o = (in_i[0] != in_i[1]) || (in_i[1] != in_i[2]);

endmodule
