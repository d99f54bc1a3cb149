// Triplicated flag that opens the mismatch counters after a reset release.
module sl_release_mask (
    input  logic       clk_i,
    input  logic [2:0] rst_ni,
    output logic       counting_o,
    output logic       mismatch_o
);

  // RELEASE MASK
  // The copies leave reset up to a cycle apart and disagree until the late
  // one has loaded once, which is not an upset. Mismatches are therefore
  // counted from the second cycle after two copies are out of reset. The
  // mask is triplicated so that a pulse on one synchronizer cannot hide an
  // upset.
  logic [1:0] armed;  // {counting, released}
  logic [1:0] armed_d;

  assign armed_d = {armed[0], 1'b1};

  /* verilator lint_off PINCONNECTEMPTY */
  sl_tmr_reg #(
      .WIDTH(2)
  ) u_armed (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: armed_d}),
      .q_o       (armed),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign counting_o = armed[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_counting_holds :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) counting_o |=> counting_o);
`endif

endmodule
