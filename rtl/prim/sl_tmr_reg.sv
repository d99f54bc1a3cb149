// Triplicated register with a majority output and a mismatch flag.
module sl_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic                        clk_i,
    input  logic [      2:0]            rst_ni,
    input  logic [      2:0][WIDTH-1:0] d_i,
    output logic [WIDTH-1:0]            q_o,
    output logic [      2:0][WIDTH-1:0] copies_o,
    output logic                        mismatch_o
);

  // COPIES
  // Each copy is reset by its own synchronizer, which synthesis keeps as a
  // separate module, so the copies cannot be merged into one flop.
  for (genvar k = 0; k < 3; k++) begin : g_copy
    (* keep *) logic [WIDTH-1:0] copy_q;

    always_ff @(posedge clk_i or negedge rst_ni[k]) begin
      if (!rst_ni[k]) begin
        copy_q <= RESET_VALUE;
      end else begin
        copy_q <= d_i[k];
      end
    end

    assign copies_o[k] = copy_q;
  end

  // VOTE
  sl_voter #(
      .WIDTH(WIDTH)
  ) u_voter (
      .in_i      (copies_o),
      .out_o     (q_o),
      .mismatch_o(mismatch_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !$isunknown(q_o));
`endif

endmodule
