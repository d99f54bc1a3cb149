// BX table storage, 512 rows of up to 128 bits in two one-port macros.
module sl_px_table_ram #(
    parameter  int unsigned WIDTH  = 108,
    localparam int unsigned RowAw  = 9,
    localparam int unsigned MacroW = 128
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [RowAw-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             rd_bank_i,  // bank of the word on the macro outputs
    output logic [WIDTH-1:0] rdata_o
);

  localparam int unsigned BankAw = RowAw - 1;
  localparam int unsigned NumBanks = 2;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0][MacroW-1:0] bank_rdata;  // the bits above WIDTH are written as zero
  /* verilator lint_on UNUSEDSIGNAL */

  // MACROS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    fakeram_256x128 u_macro (
        .rd_out (bank_rdata[b]),
        .addr_in(addr_i[BankAw-1:0]),
        .we_in  (we_i),
        .wd_in  (MacroW'(wdata_i)),
        .clk    (clk_i),
        .ce_in  (ce_i && addr_i[BankAw] == 1'(b))
    );
  end

  // READ MUX
  assign rdata_o = bank_rdata[rd_bank_i][WIDTH-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH <= MacroW)
    else $error("sl_px_table_ram: a row must fit a 128-bit macro word");
  end

  a_addr_known :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));
  a_wdata_known :
  assert property (@(posedge clk_i) ce_i && we_i |-> !$isunknown(wdata_i));
`endif

endmodule
