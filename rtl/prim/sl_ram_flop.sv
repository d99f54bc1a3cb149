// Flop array with one write port and registered read ports.
module sl_ram_flop #(
    parameter int unsigned WORDS = 16,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned NUM_READ = 1,
    localparam int unsigned AddrW = $clog2(WORDS)
) (
    input  logic                           clk_i,
    input  logic                           we_i,
    input  logic [   AddrW-1:0]            waddr_i,
    input  logic [   WIDTH-1:0]            wdata_i,
    input  logic [NUM_READ-1:0][AddrW-1:0] raddr_i,
    output logic [NUM_READ-1:0][WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[WORDS];

  // WRITE
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // READ
  for (genvar r = 0; r < NUM_READ; r++) begin : g_read
    always_ff @(posedge clk_i) begin
      rdata_o[r] <= mem_q[raddr_i[r]];
    end
  end

  // ASSERTIONS
  initial begin
    assert (WORDS * WIDTH <= 4096)
    else $error("sl_ram_flop: arrays over 4096 bits go to an SRAM macro");
  end

endmodule
