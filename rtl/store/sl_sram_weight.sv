// Weight SRAM of 512 x 72 bits built from two data macros and one check-bit macro.
module sl_sram_weight
  import sl_pkg::*;
#(
    localparam int unsigned CheckW = sl_ecc_bits(WordW),
    localparam int unsigned CodeW  = WordW + CheckW
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [SramAw-1:0] addr_i,
    input  logic [ CodeW-1:0] wdata_i,
    input  logic              rbank_i,  // bank of the word on the macro outputs
    output logic [ CodeW-1:0] rdata_o
);

  localparam int unsigned BankAw = SramAw - 1;
  localparam int unsigned NumBanks = 2;

  logic [NumBanks-1:0][WordW-1:0] bank_rdata;
  logic [CheckW-1:0] check_rdata;

  // DATA MACROS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    fakeram_256x64 u_data (
        .rd_out (bank_rdata[b]),
        .addr_in(addr_i[BankAw-1:0]),
        .we_in  (we_i),
        .wd_in  (wdata_i[WordW-1:0]),
        .clk    (clk_i),
        .ce_in  (ce_i && (addr_i[BankAw] == 1'(b)))
    );
  end

  // CHECK-BIT MACRO
  fakeram_512x8 u_check (
      .rd_out (check_rdata),
      .addr_in(addr_i),
      .we_in  (we_i),
      .wd_in  (wdata_i[CodeW-1:WordW]),
      .clk    (clk_i),
      .ce_in  (ce_i)
  );

  // READ MUX
  // The check bits of both banks sit in one macro, so the data bank is chosen
  // by rbank_i, which the caller takes from voted state of the data cycle. A
  // single-copy select here would pair the check bits with the other bank's
  // data, a mix that the code cannot correct and may take for a single error.
  assign rdata_o = {check_rdata, bank_rdata[rbank_i]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));
  a_wdata_known :
  assert property (@(posedge clk_i) ce_i && we_i |-> !$isunknown(wdata_i));
`endif

endmodule
