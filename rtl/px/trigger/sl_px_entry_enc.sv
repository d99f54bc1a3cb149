// SEC-DED encoder of a trigger-queue entry in independent segments.
module sl_px_entry_enc #(
    parameter  int unsigned DATA_W   = 217,
    parameter  int unsigned NUM_SEG  = 4,
    localparam int unsigned SegW     = (DATA_W + NUM_SEG - 1) / NUM_SEG,
    localparam int unsigned SegCodeW = SegW + sl_prim_pkg::sl_ecc_bits(SegW),
    localparam int unsigned CODE_W   = NUM_SEG * SegCodeW
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  logic [NUM_SEG*SegW-1:0] padded;

  assign padded = (NUM_SEG * SegW)'(data_i);

  // SEGMENTS
  for (genvar s = 0; s < NUM_SEG; s++) begin : g_seg
    sl_secded_enc #(
        .DATA_W(SegW)
    ) u_enc (
        .data_i(padded[s*SegW+:SegW]),
        .code_o(code_o[s*SegCodeW+:SegCodeW])
    );
  end

endmodule
