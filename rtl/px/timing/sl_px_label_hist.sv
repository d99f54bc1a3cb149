// BX label history, a SEC-DED flop array indexed by the crossing number.
module sl_px_label_hist
  import sl_px_pkg::*;
#(
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned AddrW = $clog2(DEPTH)
) (
    input  logic              clk_i,
    // The assertions are disabled on the same reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              run_i,
    input  logic [CycleW-1:0] cyc_i,
    input  logic [ AddrW-1:0] waddr_i,      // crossing c
    input  logic [   BxW-1:0] bx_i,
    input  logic [ AddrW-1:0] raddr_i,      // crossing b
    input  logic              valid_i,      // b is at or after the start
    output logic [   BxW-1:0] close_bx_o,
    output logic              single_o,
    output logic              double_o
);

  localparam int unsigned CodeW = BxW + sl_prim_pkg::sl_ecc_bits(BxW);
  localparam logic [CycleW-1:0] CycWrite = 3'd1;  // run is still low in cycle 0 of the first slot
  localparam logic [CycleW-1:0] CycCapture = 3'd1;  // read data of cycle 0 valid

  logic we;
  logic [CodeW-1:0] wcode;
  logic [CodeW-1:0] rcode;
  logic [BxW-1:0] rdata;
  logic single;
  logic double;
  logic capture;
  logic [BxW-1:0] close_bx_q;
  logic single_q;
  logic double_q;

  // WRITE
  assign we = run_i && cyc_i == CycWrite;

  sl_secded_enc #(
      .DATA_W(BxW)
  ) u_enc (
      .data_i(bx_i),
      .code_o(wcode)
  );

  sl_ram_flop #(
      .WORDS   (DEPTH),
      .WIDTH   (CodeW),
      .NUM_READ(1)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr_i),
      .wdata_i(wcode),
      .raddr_i(raddr_i),
      .rdata_o(rcode)
  );

  // READ AND CORRECT
  sl_secded_dec #(
      .DATA_W(BxW)
  ) u_dec (
      .code_i  (rcode),
      .data_o  (rdata),
      .single_o(single),
      .double_o(double)
  );

  // Rows before the start were not all written since the reset, so errors
  // are counted only for a valid closing request.
  assign capture = run_i && cyc_i == CycCapture;

  always_ff @(posedge clk_i) begin
    if (capture) begin
      close_bx_q <= rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      single_q <= 1'b0;
      double_q <= 1'b0;
    end else begin
      single_q <= capture && valid_i && single;
      double_q <= capture && valid_i && double;
    end
  end

  assign close_bx_o = close_bx_q;
  assign single_o   = single_q;
  assign double_o   = double_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == 2 ** AddrW && DEPTH >= DrainMax + 2)
    else $error("sl_px_label_hist: the history must hold D + 2 crossings");
  end

  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_vote_ni)
    run_i && valid_i |-> raddr_i != waddr_i);
`endif

endmodule
