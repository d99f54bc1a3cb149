// Dense-layer requantization of the latent accumulators to 9-bit codes.
module sl_requant
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                                     clk_i,
    input  logic [CFG.num_latent-1:0][DenseAccW-1:0] acc_i,
    input  logic [CFG.num_latent-1:0][    BiasW-1:0] bias_i,
    input  logic [        ShiftW-1:0]                shift_i,
    output logic [CFG.num_latent-1:0][  LatentW-1:0] latent_o
);

  localparam int unsigned BiasedW = DenseAccW + 1;
  localparam int unsigned RoundedW = BiasedW;
  localparam int unsigned RoundW = (1 << ShiftW) - 1;
  localparam logic [LatentW-1:0] LatentMax = '1;

  logic [CFG.num_latent-1:0][BiasedW-1:0] biased_q;
  logic [CFG.num_latent-1:0][RoundedW-1:0] rounded_q;
  logic [CFG.num_latent-1:0][LatentW-1:0] latent_q;
  logic [RoundW-1:0] round_const;
  logic [CFG.num_latent-1:0][RoundedW-1:0] shifted;

  // BIAS
  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < CFG.num_latent; g++) begin
      biased_q[g] <= {acc_i[g][DenseAccW-1], acc_i[g]} +
          {{(BiasedW - BiasW) {bias_i[g][BiasW-1]}}, bias_i[g]};
    end
  end

  // RELU AND ROUNDING
  // The ReLU output is below 2^21 and the rounding term at most 2^14, so the
  // sum never reaches the sign bit position of the register.
  always_comb begin
    round_const = '0;
    if (shift_i != '0) begin
      round_const[shift_i-1] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < CFG.num_latent; g++) begin
      if (biased_q[g][BiasedW-1]) begin
        rounded_q[g] <= RoundedW'(round_const);
      end else begin
        rounded_q[g] <= biased_q[g] + RoundedW'(round_const);
      end
    end
  end

  // SHIFT AND CLAMP
  always_comb begin
    for (int unsigned g = 0; g < CFG.num_latent; g++) begin
      shifted[g] = rounded_q[g] >> shift_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned g = 0; g < CFG.num_latent; g++) begin
      if (shifted[g][RoundedW-1:LatentW] != '0) begin
        latent_q[g] <= LatentMax;
      end else begin
        latent_q[g] <= shifted[g][LatentW-1:0];
      end
    end
  end

  assign latent_o = latent_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ShiftW-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    shift_q <= shift_i;
  end

  for (genvar g = 0; g < CFG.num_latent; g++) begin : g_check
    a_relu_zero :
    assert property (@(posedge clk_i)
      biased_q[g][BiasedW-1] ##1 shift_i == shift_q |=> latent_q[g] == '0);
    a_no_wrap :
    assert property (@(posedge clk_i) ##2 !rounded_q[g][RoundedW-1]);
  end
`endif

endmodule
