// Crossing history, a SEC-DED flop array with read ports for rd_seq and out_seq.
module sl_xing_hist
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    parameter int unsigned AGE_W = 6
) (
    input  logic                  clk_i,
    input  logic                  we_i,
    input  logic     [HistAw-1:0] waddr_i,
    input  sl_xrec_t              wrec_i,
    input  logic     [HistAw-1:0] rd_addr_i,
    input  logic     [HistAw-1:0] out_addr_i,
    input  logic                  rd_check_i,   // count a correction on the rd port
    input  logic                  out_check_i,  // count a correction on the out port
    input  logic     [ AGE_W-1:0] age_i,        // crossings since the first slot
    output sl_xrec_t              rd_xrec_o,
    output sl_xrec_t              out_xrec_o,
    output logic                  ecc_o
);

  localparam int unsigned RecW = $bits(sl_xrec_t);
  localparam int unsigned CodeW = RecW + sl_ecc_bits(RecW);
  localparam int unsigned NumRead = 2;
  localparam int unsigned PortRd = 0;
  localparam int unsigned PortOut = 1;

  logic [CodeW-1:0] wcode;
  logic [NumRead-1:0][HistAw-1:0] raddr;
  logic [NumRead-1:0][CodeW-1:0] rcode;
  logic [NumRead-1:0][HistAw-1:0] raddr_q;
  logic [NumRead-1:0][RecW-1:0] rdata;
  logic [NumRead-1:0] single;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumRead-1:0] double;  // no event or counter is defined for it
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NumRead-1:0] written;

  // WRITE
  sl_secded_enc #(
      .DATA_W(RecW)
  ) u_enc (
      .data_i(wrec_i),
      .code_o(wcode)
  );

  assign raddr[PortRd]  = rd_addr_i;
  assign raddr[PortOut] = out_addr_i;

  sl_ram_flop #(
      .WORDS   (CFG.hist_depth),
      .WIDTH   (CodeW),
      .NUM_READ(NumRead)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wcode),
      .raddr_i(raddr),
      .rdata_o(rcode)
  );

  // READ AND CORRECT
  for (genvar r = 0; r < NumRead; r++) begin : g_read
    sl_secded_dec #(
        .DATA_W(RecW)
    ) u_dec (
        .code_i  (rcode[r]),
        .data_o  (rdata[r]),
        .single_o(single[r]),
        .double_o(double[r])
    );

    always_ff @(posedge clk_i) begin
      raddr_q[r] <= raddr[r];
    end

    // Entries are written in order from index 0 at the first slot, so an
    // entry above the age has not been written since.
    assign written[r] = age_i >= AGE_W'(CFG.hist_depth - 1) || AGE_W'(raddr_q[r]) <= age_i;
  end

  assign rd_xrec_o = rdata[PortRd];
  assign out_xrec_o = rdata[PortOut];
  assign ecc_o = (rd_check_i && single[PortRd] && written[PortRd]) ||
      (out_check_i && single[PortOut] && written[PortOut]);

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CFG.hist_depth == 2 ** HistAw)
    else $error("sl_xing_hist: the history depth must match the package address width");
  end
`endif

endmodule
