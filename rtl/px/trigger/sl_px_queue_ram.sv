// Trigger-queue memory on one 64 x 256 one-port macro.
module sl_px_queue_ram #(
    parameter  int unsigned WORDS = 32,
    parameter  int unsigned WIDTH = 248,
    localparam int unsigned AddrW = $clog2(WORDS)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o   // valid in the cycle after a read
);

  localparam int unsigned MacroWords = 64;
  localparam int unsigned MacroAw = 6;
  localparam int unsigned MacroW = 256;

  // Bits above WIDTH are written as zero and not read back.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MacroW-1:0] rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // MACRO
  fakeram7_64x256 u_macro (
      .rd_out (rdata),
      .addr_in(MacroAw'(addr_i)),
      .we_in  (we_i),
      .wd_in  (MacroW'(wdata_i)),
      .clk    (clk_i),
      .ce_in  (ce_i)
  );

  assign rdata_o = rdata[WIDTH-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (WORDS <= MacroWords && WIDTH <= MacroW)
    else $error("sl_px_queue_ram: the queue does not fit the 64 x 256 macro");
  end

  a_addr_known :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));
  a_wdata_known :
  assert property (@(posedge clk_i) ce_i && we_i |-> !$isunknown(wdata_i));
`endif

endmodule
