// L1 distance of the latent codes from the latent reference.
module sl_l1_distance
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                                   clk_i,
    input  logic [CFG.num_latent-1:0][LatentW-1:0] latent_i,
    input  logic [CFG.num_latent-1:0][LatentW-1:0] ref_i,
    output logic [           L1W-1:0]              l1_o
);

  localparam int unsigned Operands = 16;
  localparam int unsigned DiffW = LatentW + 1;

  typedef logic [L1W-1:0] operand_t;
  typedef operand_t [1:0] pair_t;

  logic [CFG.num_latent-1:0][DiffW-1:0] diff_up;
  logic [CFG.num_latent-1:0][LatentW-1:0] diff_down;
  logic [CFG.num_latent-1:0][LatentW-1:0] dist_q;
  logic [Operands-1:0][L1W-1:0] level0;
  logic [Operands/2-1:0][L1W-1:0] level1;
  logic [Operands/4-1:0][L1W-1:0] level2;
  logic [Operands/8-1:0][L1W-1:0] level3;
  logic [L1W-1:0] l1_q;

  // Full adders across the word, carries shifted up one place
  function automatic pair_t compress3(input operand_t a, input operand_t b, input operand_t c);
    pair_t result;
    result[0] = a ^ b ^ c;
    result[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  function automatic pair_t compress4(input operand_t a, input operand_t b, input operand_t c,
                                      input operand_t d);
    pair_t first;
    first = compress3(a, b, c);
    return compress3(first[0], first[1], d);
  endfunction

  // ABSOLUTE DIFFERENCE
  always_comb begin
    for (int unsigned g = 0; g < CFG.num_latent; g++) begin
      diff_up[g]   = {1'b0, latent_i[g]} - {1'b0, ref_i[g]};
      diff_down[g] = ref_i[g] - latent_i[g];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < CFG.num_latent; g++) begin
      dist_q[g] <= diff_up[g][DiffW-1] ? diff_down[g] : diff_up[g][LatentW-1:0];
    end
  end

  // COMPRESSOR TREE
  // The sum is below 2^13, so carries out of the top bit can be dropped.
  always_comb begin
    for (int unsigned i = 0; i < Operands; i++) begin
      level0[i] = L1W'(dist_q[i]);
    end
    for (int unsigned i = 0; i < Operands / 4; i++) begin
      level1[2*i+:2] = compress4(level0[4*i], level0[4*i+1], level0[4*i+2], level0[4*i+3]);
    end
    for (int unsigned i = 0; i < Operands / 8; i++) begin
      level2[2*i+:2] = compress4(level1[4*i], level1[4*i+1], level1[4*i+2], level1[4*i+3]);
    end
    level3 = compress4(level2[0], level2[1], level2[2], level2[3]);
  end

  // FINAL ADD
  always_ff @(posedge clk_i) begin
    l1_q <= level3[0] + level3[1];
  end

  assign l1_o = l1_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_latent == Operands)
    else $error("sl_l1_distance: the compressor tree is laid out for 16 codes");
  end

  logic [L1W-1:0] l1_expected;

  always_comb begin
    l1_expected = '0;
    for (int unsigned g = 0; g < CFG.num_latent; g++) begin
      l1_expected += L1W'(dist_q[g]);
    end
  end

  a_tree_sum :
  assert property (@(posedge clk_i) ##1 l1_q == $past(l1_expected));
`endif

endmodule
