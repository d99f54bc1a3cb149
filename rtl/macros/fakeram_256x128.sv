// Simulation model of the ASAP7 fakeram_256x128 single-port macro.
module fakeram_256x128 (
    output logic [127:0] rd_out,
    input logic [7:0] addr_in,
    input logic we_in,
    input logic [127:0] wd_in,
    input logic clk,
    input logic ce_in
);

  logic [127:0] mem[256]  /*verilator public_flat_rw*/;

  // ACCESS
  // Read data is the old word on a write, and unknown when the macro is idle.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
