// Three independent reset synchronizers and their majority.
module sl_rst_gen (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic [2:0] rst_no,
    output logic       rst_vote_no
);

  for (genvar k = 0; k < 3; k++) begin : g_sync
    (* keep_hierarchy *)
    sl_rst_sync u_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .rst_no(rst_no[k])
    );
  end

  // MAJORITY RESET
  // Flops that are not triplicated take this reset, so an upset in one
  // synchronizer neither pulses it nor moves its release. The majority is
  // monotone, so one input changing alone cannot make it glitch.
  assign rst_vote_no = (rst_no[0] & rst_no[1]) | (rst_no[1] & rst_no[2]) | (rst_no[0] & rst_no[2]);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_release_together :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      rst_no[0]
  ) |-> ##[0:1] rst_no[1] && rst_no[2]);
`endif

endmodule
