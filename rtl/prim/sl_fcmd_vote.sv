// Fast-command sampling, bitwise vote and (8,4) extended Hamming decode.
module sl_fcmd_vote
  import sl_prim_pkg::*;
#(
    parameter int unsigned CYCLE_W = 4,
    parameter logic [CYCLE_W-1:0] FIRST_SAMPLE = '0  // three samples from this cycle on
) (
    input  logic                 clk_i,
    input  logic [          7:0] fcmd_i,
    input  logic [  CYCLE_W-1:0] cyc_i,
    input  logic                 decode_i,     // the three samples are complete
    output logic [FcmdCodes-1:0] near_o,       // voted byte within one bit of codeword i
    output logic                 corrected_o,
    output logic                 detected_o
);

  localparam int unsigned NumSamples = 3;

  // At most one bit apart
  function automatic logic near(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] diff;
    diff = a ^ b;
    return (diff & (diff - 8'd1)) == '0;
  endfunction

  logic [NumSamples-1:0][7:0] sample_q;
  logic [7:0] voted;
  logic [FcmdCodes-1:0] exact_code;

  // SAMPLES
  for (genvar s = 0; s < NumSamples; s++) begin : g_sample
    always_ff @(posedge clk_i) begin
      if (cyc_i == FIRST_SAMPLE + CYCLE_W'(unsigned'(s))) begin
        sample_q[s] <= fcmd_i;
      end
    end
  end

  assign voted = (sample_q[0] & sample_q[1]) | (sample_q[1] & sample_q[2]) |
      (sample_q[0] & sample_q[2]);

  // DECODE
  always_comb begin
    for (int unsigned j = 0; j < FcmdCodes; j++) begin
      near_o[j] = near(voted, FcmdCodewords[j]);
      exact_code[j] = voted == FcmdCodewords[j];
    end
  end

  assign corrected_o = decode_i && |near_o && !(|exact_code);
  assign detected_o  = decode_i && !(|near_o);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge clk_i) !(corrected_o && detected_o));
  a_one_codeword :
  assert property (@(posedge clk_i) decode_i |-> $onehot0(near_o));
`endif

endmodule
