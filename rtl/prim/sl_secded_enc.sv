// Extended Hamming SEC-DED encoder.
module sl_secded_enc #(
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned CODE_W = DATA_W + sl_prim_pkg::sl_ecc_bits(DATA_W)
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  localparam int unsigned HammingBits = sl_prim_pkg::sl_ecc_bits(DATA_W) - 1;
  localparam int unsigned HammingW = CODE_W - 1;

  // Position (1-based) of data bit j among the non-power-of-two positions
  function automatic int unsigned data_pos(input int unsigned j);
    int unsigned pos;
    pos = j + 1;
    for (int unsigned i = 0; i < 16; i++) begin
      if ((1 << i) <= pos) pos++;
    end
    return pos;
  endfunction

  // Positions covered by check bit i
  function automatic logic [HammingW-1:0] check_mask(input int unsigned i);
    logic [HammingW-1:0] mask;
    for (int unsigned p = 1; p <= HammingW; p++) begin
      mask[p-1] = ((p >> i) & 1) == 1;
    end
    return mask;
  endfunction

  logic [HammingW-1:0] placed;
  logic [HammingW-1:0] hamming;

  // PLACE DATA
  // Positions and masks are localparams, because Verilator evaluates a
  // function called in an assign at run time.
  for (genvar p = 0; p < HammingBits; p++) begin : g_hole
    assign placed[(1<<p)-1] = 1'b0;
  end

  for (genvar j = 0; j < DATA_W; j++) begin : g_place
    localparam int unsigned Pos = data_pos(j);
    assign placed[Pos-1] = data_i[j];
  end

  // CHECK BITS
  for (genvar p = 1; p <= HammingW; p++) begin : g_check
    if ((p & (p - 1)) == 0) begin : g_parity
      localparam logic [HammingW-1:0] Mask = check_mask($clog2(p));
      assign hamming[p-1] = ^(placed & Mask);
    end else begin : g_data
      assign hamming[p-1] = placed[p-1];
    end
  end

  assign code_o = {^hamming, hamming};

endmodule
