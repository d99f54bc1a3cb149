// Small flop array with prioritized write ports and combinational read ports.
module sl_px_flop_array #(
    parameter  int unsigned WORDS     = 8,
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned NUM_WRITE = 1,
    parameter  int unsigned NUM_READ  = 1,
    localparam int unsigned AddrW     = $clog2(WORDS)
) (
    input  logic                            clk_i,
    input  logic [NUM_WRITE-1:0]            we_i,
    input  logic [NUM_WRITE-1:0][AddrW-1:0] waddr_i,
    input  logic [NUM_WRITE-1:0][WIDTH-1:0] wdata_i,
    input  logic [ NUM_READ-1:0][AddrW-1:0] raddr_i,
    output logic [ NUM_READ-1:0][WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[WORDS];

  // WRITE
  // The last port wins, but the users never write one word from two ports.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NUM_WRITE; p++) begin
      if (we_i[p]) begin
        mem_q[waddr_i[p]] <= wdata_i[p];
      end
    end
  end

  // READ
  for (genvar r = 0; r < NUM_READ; r++) begin : g_read
    assign rdata_o[r] = mem_q[raddr_i[r]];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (WORDS * WIDTH <= 4096 && WORDS == 2 ** AddrW)
    else $error("sl_px_flop_array: a power-of-two array of at most 4096 bits");
  end

  for (genvar p = 0; p < NUM_WRITE; p++) begin : g_assert
    for (genvar q = p + 1; q < NUM_WRITE; q++) begin : g_pair
      a_one_writer :
      assert property (@(posedge clk_i) we_i[p] && we_i[q] |-> waddr_i[p] != waddr_i[q]);
    end
    a_waddr_known :
    assert property (@(posedge clk_i) we_i[p] |-> !$isunknown(waddr_i[p]));
  end
`endif

endmodule
