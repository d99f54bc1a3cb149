// Ping-pong buffer of the convolution activations read by the dense layer.
module sl_act_buffer
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned NumPairs = CFG.num_tiles * CFG.num_filters,
    localparam int unsigned PosW = $clog2(CFG.conv_cycles),
    localparam int unsigned StepW = $clog2(CFG.ring_depth - CFG.conv_cycles)
) (
    input  logic                                 clk_i,
    input  logic                                 we_i,
    input  logic                                 wbank_i,
    input  logic [           PosW-1:0]           wpos_i,   // output position j
    input  logic [       NumPairs-1:0][ActW-1:0] wdata_i,  // index 8t+k
    input  logic                                 rbank_i,
    input  logic [          StepW-1:0]           rstep_i,  // dense cycle d
    output logic [CFG.dense_width-1:0][ActW-1:0] rdata_o
);

  localparam int unsigned Positions = CFG.conv_cycles;
  localparam int unsigned Entries = NumPairs * Positions;
  localparam int unsigned Width = CFG.dense_width;
  localparam int unsigned Steps = CFG.ring_depth - CFG.conv_cycles;

  // Entry i = 32t + 4k + j, the dense-layer input order
  logic [Entries-1:0][ActW-1:0] bank_q[2];
  logic [Entries-1:0][ActW-1:0] read_bank;

  // WRITE
  // Every pair writes one position per cycle, so an entry has a single
  // write enable and no address decoder is shared between pairs.
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      for (int p = 0; p < NumPairs; p++) begin
        bank_q[wbank_i][Positions*p+32'(wpos_i)] <= wdata_i[p];
      end
    end
  end

  // READ
  assign read_bank = bank_q[rbank_i];

  always_comb begin
    for (int i = 0; i < Width; i++) begin
      rdata_o[i] = '0;
      for (int d = 0; d < Steps; d++) begin
        if (32'(rstep_i) == d && Width * d + i < Entries) begin
          rdata_o[i] = read_bank[Width*d+i];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Width * Steps >= Entries)
    else $error("sl_act_buffer: %0d dense cycles cannot read %0d activations", Steps, Entries);
  end
`endif

endmodule
