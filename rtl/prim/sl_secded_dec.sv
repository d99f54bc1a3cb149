// Extended Hamming SEC-DED decoder.
module sl_secded_dec #(
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned CODE_W = DATA_W + sl_prim_pkg::sl_ecc_bits(DATA_W)
) (
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              single_o,
    output logic              double_o
);

  localparam int unsigned HammingBits = sl_prim_pkg::sl_ecc_bits(DATA_W) - 1;
  localparam int unsigned HammingW = CODE_W - 1;

  function automatic int unsigned data_pos(input int unsigned j);
    int unsigned pos;
    pos = j + 1;
    for (int unsigned i = 0; i < 16; i++) begin
      if ((1 << i) <= pos) pos++;
    end
    return pos;
  endfunction

  function automatic logic [HammingW-1:0] check_mask(input int unsigned i);
    logic [HammingW-1:0] mask;
    for (int unsigned p = 1; p <= HammingW; p++) begin
      mask[p-1] = ((p >> i) & 1) == 1;
    end
    return mask;
  endfunction

  logic [HammingBits-1:0] syndrome;
  logic                   parity_odd;
  logic [   HammingW-1:0] corrected;

  // SYNDROME
  // Masks and positions are localparams, because Verilator evaluates a
  // function called in an assign at run time.
  for (genvar i = 0; i < HammingBits; i++) begin : g_syndrome
    localparam logic [HammingW-1:0] Mask = check_mask(i);
    assign syndrome[i] = ^(code_i[HammingW-1:0] & Mask);
  end

  assign parity_odd = ^code_i;

  // CORRECT
  // A syndrome past the last position with odd parity is an error of three
  // or more bits, so it is reported as uncorrectable rather than applied.
  always_comb begin
    corrected = code_i[HammingW-1:0];
    single_o  = 1'b0;
    double_o  = 1'b0;
    if (parity_odd) begin
      if (syndrome == '0) begin
        single_o = 1'b1;
      end else if (32'(syndrome) <= HammingW) begin
        single_o = 1'b1;
        corrected[syndrome-1] = ~corrected[syndrome-1];
      end else begin
        double_o = 1'b1;
      end
    end else if (syndrome != '0) begin
      double_o = 1'b1;
    end
  end

  // EXTRACT
  for (genvar j = 0; j < DATA_W; j++) begin : g_extract
    localparam int unsigned Pos = data_pos(j);
    assign data_o[j] = corrected[Pos-1];
  end

endmodule
