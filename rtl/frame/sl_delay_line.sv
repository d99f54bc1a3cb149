// Delay line of encoded frames, indexed by sender crossing.
module sl_delay_line
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned AddrW = $clog2(CFG.hist_depth)
) (
    input  logic                        clk_i,
    input  sl_dline_entry_t             entry_i,
    input  logic                        we_i,
    input  logic            [AddrW-1:0] waddr_i,
    input  logic            [AddrW-1:0] raddr_i,
    output sl_dline_entry_t             entry_o,
    output logic                        single_o,
    output logic                        double_o
);

  localparam int unsigned DataW = $bits(sl_dline_entry_t);
  localparam int unsigned CodeW = DataW + sl_ecc_bits(DataW);

  logic [CodeW-1:0] code;
  logic [CodeW-1:0] code_q;
  logic [CodeW-1:0] rdata;

  // ENCODE
  sl_secded_enc #(
      .DATA_W(DataW)
  ) u_enc (
      .data_i(entry_i),
      .code_o(code)
  );

  always_ff @(posedge clk_i) begin
    code_q <= code;
  end

  // STORAGE
  sl_ram_flop #(
      .WORDS   (CFG.hist_depth),
      .WIDTH   (CodeW),
      .NUM_READ(1)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(code_q),
      .raddr_i(raddr_i),
      .rdata_o(rdata)
  );

  // DECODE
  sl_secded_dec #(
      .DATA_W(DataW)
  ) u_dec (
      .code_i  (rdata),
      .data_o  (entry_o),
      .single_o(single_o),
      .double_o(double_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_waddr_known :
  assert property (@(posedge clk_i) we_i |-> !$isunknown(waddr_i));
  a_one_verdict :
  assert property (@(posedge clk_i) !(single_o && double_o));
`endif

endmodule
