// SEC-DED decoder of a trigger-queue entry in independent segments.
module sl_px_entry_dec #(
    parameter  int unsigned DATA_W   = 217,
    parameter  int unsigned NUM_SEG  = 4,
    localparam int unsigned SegW     = (DATA_W + NUM_SEG - 1) / NUM_SEG,
    localparam int unsigned SegCodeW = SegW + sl_prim_pkg::sl_ecc_bits(SegW),
    localparam int unsigned CODE_W   = NUM_SEG * SegCodeW
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              single_o,  // corrected in at least one segment
    output logic              double_o   // uncorrectable in at least one segment
);

  // The padding bits above DATA_W are encoded as zero and not read back.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SEG*SegW-1:0] padded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_SEG-1:0] single;
  logic [NUM_SEG-1:0] double;

  // SEGMENTS
  for (genvar s = 0; s < NUM_SEG; s++) begin : g_seg
    sl_secded_dec #(
        .DATA_W(SegW)
    ) u_dec (
        .code_i  (code_i[s*SegCodeW+:SegCodeW]),
        .data_o  (padded[s*SegW+:SegW]),
        .single_o(single[s]),
        .double_o(double[s])
    );
  end

  assign data_o   = padded[DATA_W-1:0];
  assign single_o = |single;
  assign double_o = |double;

endmodule
