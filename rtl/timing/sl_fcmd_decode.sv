// Fast-command decode into the autoencoder's commands.
module sl_fcmd_decode
  import sl_prim_pkg::*;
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

  logic [FcmdCodes-1:0] near_code;

  sl_fcmd_vote #(
      .CYCLE_W     (CycleW),
      .FIRST_SAMPLE(CycFcmdSample0)
  ) u_vote (
      .clk_i      (clk_i),
      .fcmd_i     (fcmd_i),
      .cyc_i      (cyc_i),
      .decode_i   (decode_i),
      .near_o     (near_code),
      .corrected_o(corrected_o),
      .detected_o (detected_o)
  );

  // COMMANDS
  // The other codewords are reserved and act as IDLE.
  always_comb begin
    cmd_o = CmdNone;
    if (near_code[FcmdIdxOrbitStart]) begin
      cmd_o = CmdOrbitStart;
    end else if (near_code[FcmdIdxLinkReset]) begin
      cmd_o = CmdLinkReset;
    end else if (near_code[FcmdIdxCounterReset]) begin
      cmd_o = CmdCounterReset;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_command_near :
  assert property (@(posedge clk_i) decode_i && cmd_o != CmdNone |-> |near_code);
`endif

endmodule
