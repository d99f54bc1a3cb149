// Convolution bias, ReLU, rounding shift and clamp to 8-bit activations.
module sl_conv_requant
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned NumPairs = CFG.num_tiles * CFG.num_filters
) (
    input  logic                              clk_i,
    input  logic [NumPairs-1:0][ConvAccW-1:0] sum_i,    // signed, index 8t+k
    input  logic [NumPairs-1:0][   BiasW-1:0] bias_i,   // signed, used with sum_i
    input  logic [  ShiftW-1:0]               shift_i,  // used one cycle after sum_i
    output logic [NumPairs-1:0][    ActW-1:0] act_o     // two cycles after sum_i
);

  localparam int unsigned BiasedW = ConvAccW + 1;
  localparam int unsigned ScaledW = BiasedW;
  localparam int unsigned RoundedW = ScaledW - 1;
  localparam logic [ActW-1:0] ActMax = '1;

  logic [NumPairs-1:0][ BiasedW-1:0] biased_q;
  logic [NumPairs-1:0][ ScaledW-1:0] scaled_q;
  logic [NumPairs-1:0][ ScaledW-1:0] incremented;
  logic [NumPairs-1:0][RoundedW-1:0] rounded;

  // BIAS
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPairs; p++) begin
      biased_q[p] <= BiasedW'($signed(sum_i[p])) + BiasedW'($signed(bias_i[p]));
    end
  end

  // RELU AND SHIFT
  // The rounding add is moved behind the shifter: (2v >> n) + 1, halved,
  // equals floor((v + 2^(n-1)) / 2^n) for n > 0 and v for n = 0, so this
  // stage needs no adder.
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPairs; p++) begin
      if (biased_q[p][BiasedW-1]) begin
        scaled_q[p] <= '0;
      end else begin
        scaled_q[p] <= {biased_q[p][BiasedW-2:0], 1'b0} >> shift_i;
      end
    end
  end

  // ROUND AND CLAMP
  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      incremented[p] = scaled_q[p] + ScaledW'(1);
      rounded[p] = incremented[p][ScaledW-1:1];
      act_o[p] = (rounded[p] > RoundedW'(ActMax)) ? ActMax : rounded[p][ActW-1:0];
    end
  end

endmodule
