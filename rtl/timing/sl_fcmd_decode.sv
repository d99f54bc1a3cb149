// Fast-command sampling, bitwise vote and (8,4) extended Hamming decode.
module sl_fcmd_decode
  import sl_pkg::*;
(
    input  logic                 clk_i,
    input  logic    [       7:0] fcmd_i,
    input  logic    [CycleW-1:0] cyc_i,
    input  logic                 decode_i,     // cycle 7 of a running crossing
    output sl_cmd_e              cmd_o,
    output logic                 corrected_o,
    output logic                 detected_o
);

  localparam int unsigned NumSamples = 3;
  localparam int unsigned NumCodes = 16;
  localparam logic [NumCodes-1:0][7:0] Codewords = {
    8'hFF,
    8'hE1,
    8'hD2,
    8'hCC,
    8'hB4,
    8'hAA,
    8'h99,
    8'h87,
    8'h78,
    8'h66,
    8'h55,
    8'h4B,
    FcmdCounterReset,
    FcmdLinkReset,
    FcmdOrbitStart,
    FcmdIdle
  };

  // At most one bit apart
  function automatic logic near(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] diff;
    diff = a ^ b;
    return (diff & (diff - 8'd1)) == '0;
  endfunction

  logic [NumSamples-1:0][7:0] sample_q;
  logic [7:0] voted;
  logic [NumCodes-1:0] near_code;
  logic [NumCodes-1:0] exact_code;

  // SAMPLES IN CYCLES 4 TO 6
  for (genvar s = 0; s < NumSamples; s++) begin : g_sample
    always_ff @(posedge clk_i) begin
      if (cyc_i == CycFcmdSample0 + CycleW'(unsigned'(s))) begin
        sample_q[s] <= fcmd_i;
      end
    end
  end

  assign voted = (sample_q[0] & sample_q[1]) | (sample_q[1] & sample_q[2]) |
      (sample_q[0] & sample_q[2]);

  // DECODE
  always_comb begin
    for (int unsigned j = 0; j < NumCodes; j++) begin
      near_code[j]  = near(voted, Codewords[j]);
      exact_code[j] = voted == Codewords[j];
    end
  end

  always_comb begin
    cmd_o = CmdNone;
    if (near(voted, FcmdOrbitStart)) begin
      cmd_o = CmdOrbitStart;
    end else if (near(voted, FcmdLinkReset)) begin
      cmd_o = CmdLinkReset;
    end else if (near(voted, FcmdCounterReset)) begin
      cmd_o = CmdCounterReset;
    end
  end

  assign corrected_o = decode_i && |near_code && !(|exact_code);
  assign detected_o  = decode_i && !(|near_code);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_outcome :
  assert property (@(posedge clk_i) !(corrected_o && detected_o));
  a_command_near :
  assert property (@(posedge clk_i) decode_i && cmd_o != CmdNone |-> |near_code);
`endif

endmodule
