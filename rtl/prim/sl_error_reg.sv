// Triplicated sticky error flags of a register file.
module sl_error_reg #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk_i,
    input  logic [      2:0] rst_ni,
    input  logic [WIDTH-1:0] set_i,
    input  logic             clear_i,
    output logic [WIDTH-1:0] error_o,
    output logic             mismatch_o
);

  logic [WIDTH-1:0] error_q;
  logic [WIDTH-1:0] error_d;

  // SET AND CLEAR
  // A new error in the cycle of the clear stays set.
  always_comb begin
    error_d = error_q;
    if (clear_i) begin
      error_d = '0;
    end
    error_d = error_d | set_i;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_flags (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: error_d}),
      .q_o       (error_q),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign error_o = error_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_error_sticky :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !clear_i |=> (error_q & $past(
      error_q
  )) == $past(
      error_q
  ));
  a_error_set :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) set_i != '0 |=> (error_q & $past(
      set_i
  )) == $past(
      set_i
  ));
`endif

endmodule
