// Fast-command vote and decode into the commands of the pixel block.
module sl_px_fcmd_decode
  import sl_prim_pkg::*;
  import sl_px_pkg::*;
(
    input  logic              clk_i,
    input  logic [       7:0] fcmd_i,
    input  logic [CycleW-1:0] cyc_i,
    input  logic              decode_i,         // last cycle of a running crossing
    output logic              orbit_start_o,
    output logic              counter_reset_o,
    output logic              trigger_o,
    output logic              resync_o,
    output logic              corrected_o,
    output logic              detected_o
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
  // LINK_RESET and the unnamed codewords are reserved and act as IDLE.
  assign orbit_start_o   = decode_i && near_code[FcmdIdxOrbitStart];
  assign counter_reset_o = decode_i && near_code[FcmdIdxCounterReset];
  assign trigger_o       = decode_i && near_code[FcmdIdxTrigger];
  assign resync_o        = decode_i && near_code[FcmdIdxResync];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_command :
  assert property (@(posedge clk_i) $onehot0(
      {orbit_start_o, counter_reset_o, trigger_o, resync_o}
  ));
  a_command_clean :
  assert property (@(posedge clk_i)
    (orbit_start_o || counter_reset_o || trigger_o || resync_o) |-> !detected_o);
`endif

endmodule
