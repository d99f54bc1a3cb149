// Proof harness: a triplicated register outvotes and repairs any single-copy upset.
module sl_tmr_reg_fv #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [WIDTH-1:0] next_i,
    input logic [      1:0] victim_i,
    input logic [WIDTH-1:0] flip_i
);

  logic [2:0][WIDTH-1:0] next_copy;
  logic [WIDTH-1:0] voted;
  logic [2:0][WIDTH-1:0] copies;
  logic mismatch;
  logic [WIDTH-1:0] reference_q;
  logic upset_q;
  logic upset;

  // UPSET MODEL
  // A flip of copy k's flop in cycle t+1 is the copy loading a wrong value at
  // the edge that ends cycle t, so the flip is applied to that copy's input.
  assign upset = (flip_i != '0) && (victim_i != 2'd3);

  for (genvar k = 0; k < 3; k++) begin : g_next
    assign next_copy[k] = (upset && victim_i == 2'(k)) ? next_i ^ flip_i : next_i;
  end

  sl_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    ({3{rst_ni}}),
      .d_i       (next_copy),
      .q_o       (voted),
      .copies_o  (copies),
      .mismatch_o(mismatch)
  );

  // REFERENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reference_q <= '0;
      upset_q <= 1'b0;
    end else begin
      reference_q <= next_i;
      upset_q <= upset;
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  logic init_done = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done <= 1'b1;
    if (!init_done) assume (!rst_ni);
    else assume (rst_ni);
    if (upset_q) assume (!upset);
    if (init_done && rst_ni) begin
      assert (voted == reference_q);
      if (!upset_q) assert (!mismatch);
    end
  end
`else
  a_single_upset : assume property (@(posedge clk_i) disable iff (!rst_ni) upset |=> !upset);
  a_voted_right : assert property (@(posedge clk_i) disable iff (!rst_ni) voted == reference_q);
  a_repaired_in_one_cycle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !upset_q |-> !mismatch);
`endif

endmodule
