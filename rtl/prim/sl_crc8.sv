// Parallel CRC-8 over a block of bits, most significant bit shifted in first.
module sl_crc8
  import sl_prim_pkg::*;
#(
    parameter int unsigned DATA_W = 32,
    parameter logic [CrcW-1:0] POLY = 8'h1D  // x^8 + x^4 + x^3 + x^2 + 1
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [  CrcW-1:0] crc_o
);

  // Data bit i is worth x^(i+8) mod POLY, so each CRC bit is the parity of a
  // fixed subset of the data bits.
  function automatic logic [CrcW-1:0][DATA_W-1:0] crc_masks();
    logic [CrcW-1:0][DATA_W-1:0] masks;
    logic [CrcW-1:0] weight;
    masks  = '0;
    weight = POLY;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      for (int unsigned b = 0; b < CrcW; b++) begin
        masks[b][i] = weight[b];
      end
      weight = {weight[CrcW-2:0], 1'b0} ^ (weight[CrcW-1] ? POLY : '0);
    end
    return masks;
  endfunction

  localparam logic [CrcW-1:0][DATA_W-1:0] Masks = crc_masks();

  // XOR NETWORK
  for (genvar b = 0; b < CrcW; b++) begin : g_bit
    assign crc_o[b] = ^(data_i & Masks[b]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (POLY[0])
    else $error("sl_crc8: the polynomial must have a constant term");
  end
`endif

endmodule
