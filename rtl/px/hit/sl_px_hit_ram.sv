// Hit memory of one group, 512 x 32 bits in two one-port macros.
module sl_px_hit_ram
  import sl_px_pkg::*;
(
    input  logic                clk_i,
    input  logic                ce_i,
    input  logic                we_i,
    input  logic [   MemAw-1:0] addr_i,
    input  logic [MemWordW-1:0] wdata_i,
    input  logic                rd_bank_i,  // bank of the word on the macro outputs
    output logic [MemWordW-1:0] rdata_o
);

  localparam int unsigned BankAw = MemAw - 1;
  localparam int unsigned NumBanks = 2;

  logic [NumBanks-1:0][MemWordW-1:0] bank_rdata;

  // MACROS
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    fakeram7_256x32 u_macro (
        .rd_out (bank_rdata[b]),
        .addr_in(addr_i[BankAw-1:0]),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk_i),
        .ce_in  (ce_i && addr_i[BankAw] == 1'(b))
    );
  end

  // READ MUX
  assign rdata_o = bank_rdata[rd_bank_i];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (BankAw == 8 && MemWordW == 32)
    else $error("sl_px_hit_ram: two 256 x 32 macros per group");
  end

  a_addr_known :
  assert property (@(posedge clk_i) ce_i |-> !$isunknown({we_i, addr_i}));
  a_wdata_known :
  assert property (@(posedge clk_i) ce_i && we_i |-> !$isunknown(wdata_i));
`endif

endmodule
