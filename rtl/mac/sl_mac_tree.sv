// Signed sum of product rows through a carry-save tree and one carry-propagate add.
module sl_mac_tree #(
    parameter int unsigned NUM_IN = 9,
    parameter int unsigned IN_W   = 14,
    parameter int unsigned SUM_W  = 18
) (
    input  logic [NUM_IN-1:0][IN_W-1:0] rows_i,  // two's complement
    output logic [ SUM_W-1:0]           sum_o
);

  logic [NUM_IN-1:0][SUM_W-1:0] widened;
  logic [       1:0][SUM_W-1:0] carry_save;

  // SIGN EXTENSION
  // The tree works modulo 2^SUM_W, which is exact because the true sum fits.
  for (genvar r = 0; r < NUM_IN; r++) begin : g_row
    assign widened[r] = SUM_W'($signed(rows_i[r]));
  end

  // CARRY-SAVE REDUCTION
  sl_csa_tree #(
      .NUM_IN (NUM_IN),
      .NUM_OUT(2),
      .WIDTH  (SUM_W)
  ) u_tree (
      .rows_i(widened),
      .rows_o(carry_save)
  );

  // CARRY-PROPAGATE ADD
  assign sum_o = carry_save[0] + carry_save[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_IN >= 2 && SUM_W > IN_W)
    else $error("sl_mac_tree: %0d rows of %0d bits into %0d bits", NUM_IN, IN_W, SUM_W);
  end
`endif

endmodule
