// Channel unpacker and energy normalizer.
module sl_unpack_norm
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions disable on the reset copies, which is not a synchronous use.
    input logic [2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input sl_types#(CFG)::aligned_t aligned_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the crossing cycle of the tick and NORM_SCALE of the shadow are used here.
    input sl_tick_t [2:0] tick_i,
    input sl_types#(CFG)::fcfg_t fcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [2:0] cfg_switch_i,
    output sl_types#(CFG)::feat_t features_o,
    output sl_evt_t evt_o
);

  // SIZES
  localparam int unsigned SlotCycles = CFG.slot_cycles;
  localparam int unsigned Columns = CFG.chan_per_link;
  localparam int unsigned Rows = CFG.num_links / CFG.num_tiles;  // links per tile
  localparam int unsigned Mults = CFG.num_tiles * Columns;  // one row of every tile
  localparam int unsigned Channels = CFG.num_links * CFG.chan_per_link;
  localparam int unsigned LeadW = $clog2(SumW);
  localparam int unsigned MantW = 12;  // m, leading one included
  localparam int unsigned IndexW = MantW - 1;
  localparam int unsigned RecipW = 14;
  localparam int unsigned CodeMantW = ChanW / 2 + 1;  // u
  localparam int unsigned CodeExpW = ChanW / 2 + 1;  // h
  localparam int unsigned ProductW = RecipW + CodeMantW;
  localparam int unsigned ShiftBias = 14;  // n = e + ShiftBias - h - k
  localparam int unsigned SignedShiftW = $clog2(SumW + ShiftBias) + 1;  // n, two's complement
  localparam int unsigned AmountW = $clog2(ProductW + 1);
  localparam int unsigned EnergyMantW = 10;
  localparam logic [ShiftW-1:0] ScaleReset = 8;
  localparam logic [RecipW-1:0] RecipMin = 8193;
  localparam logic [RecipW-1:0] RecipMax = 16380;
  localparam logic [LeadW-1:0] TopBit = LeadW'(SumW - 1);
  localparam logic [LeadW-1:0] EnergyLead = LeadW'(EnergyMantW);
  localparam logic [LeadW-1:0] EnergyBias = LeadW'(EnergyMantW - 1);

  // SCHEDULE (crossing cycles, counted on from the aligned read)
  localparam int unsigned CycSwitch = 0;
  localparam int unsigned CycAligned = int'(CycAlignRead) + 3;
  localparam int unsigned CycFrame = CycAligned + 6;  // sum, leading one, normalize, reciprocal
  localparam int unsigned CycOperand = CycFrame + 1;  // operands of row 0
  localparam int unsigned MultLatency = 2;
  localparam int unsigned CycClamp = CycOperand + 1 + MultLatency;  // shift and clamp of row 0
  localparam int unsigned CycFeatures = CycClamp + Rows - 1;  // last row goes straight out

  function automatic logic [CycleW-1:0] slot_cycle(input int unsigned count);
    return CycleW'(count % SlotCycles);
  endfunction

  localparam logic [CycleW-1:0] SwitchCycle = slot_cycle(CycSwitch);
  localparam logic [CycleW-1:0] FrameCycle = slot_cycle(CycFrame);
  localparam logic [CycleW-1:0] FeaturesCycle = slot_cycle(CycFeatures);

  typedef struct packed {
    logic [RecipW-1:0] recip;
    logic [SignedShiftW-1:0] base;  // e + ShiftBias - k
    sl_ctx_t ctx;
  } frame_t;

  typedef struct packed {
    logic left;  // n <= 0
    logic [AmountW-1:0] drop;  // n - 1, capped at ProductW
  } route_t;

  // TIMEBASE
  logic [2:0][CycleW-1:0] cycle_copies;
  logic [CycleW-1:0] cycle;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cycle_mismatch;  // the timing unit reports its own upsets
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar copy = 0; copy < 3; copy++) begin : g_cycle
    assign cycle_copies[copy] = tick_i[copy].cyc;
  end

  sl_voter #(
      .WIDTH(CycleW)
  ) u_cycle_vote (
      .in_i      (cycle_copies),
      .out_o     (cycle),
      .mismatch_o(cycle_mismatch)
  );

  // ACTIVE NORM_SCALE
  // The copy loads in cycle 0 of x_0 and is sampled only by the frame register
  // in cycle 9, so the frame read in x_0 - 1 has already taken the old value and
  // the pulse needs no delay.
  logic [ShiftW-1:0] scale;
  logic [2:0][ShiftW-1:0] scale_next;
  logic [2:0][ShiftW-1:0] scale_copies;
  logic scale_mismatch;

  for (genvar copy = 0; copy < 3; copy++) begin : g_scale
    assign scale_next[copy] = cfg_switch_i[copy] ? fcfg_i.norm_scale : scale;
  end

  sl_tmr_reg #(
      .WIDTH      (ShiftW),
      .RESET_VALUE(ScaleReset)
  ) u_scale (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (scale_next),
      .q_o       (scale),
      .copies_o  (scale_copies),
      .mismatch_o(scale_mismatch)
  );

  always_comb begin
    evt_o = '0;
    evt_o[EvTmrNorm] = scale_mismatch;
  end

  // CHANNEL SUM
  typedef logic [Channels-1:0][ChanW-1:0] codes_t;

  codes_t codes;
  logic [SumW-1:0] sum;

  assign codes = codes_t'(aligned_i.word);

  sl_norm_sum #(
      .NUM_CHANNELS(Channels)
  ) u_sum (
      .clk_i (clk_i),
      .code_i(codes),
      .sum_o (sum)
  );

  // LEADING ONE
  logic [LeadW-1:0] lead;
  logic [LeadW-1:0] lead_q;
  logic zero_q;

  always_comb begin
    lead = '0;
    for (int unsigned i = 1; i < SumW; i++) begin
      if (sum[i]) begin
        lead = LeadW'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lead_q <= lead;
    zero_q <= sum == '0;
  end

  // NORMALIZE
  // The sum stays valid for a whole crossing, so this stage reads it directly
  // next to the registered leading-one position.
  logic [IndexW-1:0] index;  // m - 2048, the bits below the leading one
  logic [EnergyMantW-1:0] fraction;
  logic [EnergyW-1:0] energy;
  logic [EnergyW-1:0] energy_q;
  logic [IndexW-1:0] index_q;

  assign index = IndexW'((sum << (TopBit - lead_q)) >> (SumW - 1 - IndexW));
  assign fraction = index[IndexW-1-:EnergyMantW];

  always_comb begin
    if (lead_q >= EnergyLead) begin
      energy = {lead_q - EnergyBias, fraction};
    end else begin
      energy = EnergyW'(sum[EnergyMantW-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    energy_q <= energy;
    index_q  <= index;
  end

  // RECIPROCAL
  logic [RecipW-1:0] recip;
  logic [RecipW-1:0] recip_q;

  sl_recip_rom u_recip (
      .index_i(index_q),
      .recip_o(recip)
  );

  always_ff @(posedge clk_i) begin
    recip_q <= recip;
  end

  // FRAME REGISTER
  logic [Channels-1:0] full_scale;
  frame_t frame;
  frame_t frame_q;

  for (genvar c = 0; c < Channels; c++) begin : g_full_scale
    assign full_scale[c] = codes[c] == '1;
  end

  always_comb begin
    frame.recip = recip_q;
    frame.base = SignedShiftW'(lead_q) + SignedShiftW'(ShiftBias) - SignedShiftW'(scale);
    frame.ctx = aligned_i.ctx;
    frame.ctx.zero_sum = zero_q;
    frame.ctx.saturated = |full_scale;
    frame.ctx.energy = energy_q;
  end

  always_ff @(posedge clk_i) begin
    if (cycle == FrameCycle) begin
      frame_q <= frame;
    end
  end

  // OPERANDS
  // Multiplier t * Columns + x takes column x of row q of tile t, which is
  // byte x of link t * Rows + q.
  logic [Rows-1:0] operand_select;
  logic [Mults-1:0][ChanW-1:0] row_codes;
  logic [Mults-1:0][CodeMantW-1:0] operand;
  logic [Mults-1:0][CodeExpW-1:0] row_exponent;
  logic [Mults-1:0][SignedShiftW-1:0] shift;
  route_t [Mults-1:0] route;
  logic [Mults-1:0][CodeMantW-1:0] operand_q;
  route_t [Mults-1:0] route_q;

  for (genvar q = 0; q < Rows; q++) begin : g_select
    assign operand_select[q] = cycle == slot_cycle(CycOperand + q);
  end

  always_comb begin
    row_codes = '0;
    for (int unsigned q = 0; q < Rows; q++) begin
      for (int unsigned t = 0; t < CFG.num_tiles; t++) begin
        for (int unsigned x = 0; x < Columns; x++) begin
          row_codes[t*Columns+x] |= {ChanW{operand_select[q]}} & codes[(t*Rows+q)*Columns+x];
        end
      end
    end
  end

  for (genvar m = 0; m < Mults; m++) begin : g_operand
    sl_norm_decode u_decode (
        .code_i    (row_codes[m]),
        .mantissa_o(operand[m]),
        .exponent_o(row_exponent[m])
    );

    // n is two's complement. A negative n only sets the left flag.
    assign shift[m] = frame_q.base - SignedShiftW'(row_exponent[m]);
    assign route[m].left = shift[m][SignedShiftW-1] || shift[m] == '0;
    assign route[m].drop = shift[m] > SignedShiftW'(ProductW) ? AmountW'(ProductW)
                                                          : AmountW'(shift[m] - 1'b1);
  end

  always_ff @(posedge clk_i) begin
    if (|operand_select) begin
      operand_q <= operand;
      route_q   <= route;
    end
  end

  // The shift of each product follows it through the multiplier.
  route_t [MultLatency-1:0][Mults-1:0] route_delay_q;

  always_ff @(posedge clk_i) begin
    route_delay_q[0] <= route_q;
    for (int unsigned i = 1; i < MultLatency; i++) begin
      route_delay_q[i] <= route_delay_q[i-1];
    end
  end

  // MULTIPLY, SHIFT AND CLAMP
  logic [Mults-1:0][ProductW-1:0] product;
  logic [Mults-1:0][FeatW-1:0] row_features;

  for (genvar m = 0; m < Mults; m++) begin : g_mult
    sl_norm_mult #(
        .A_W(RecipW),
        .B_W(CodeMantW)
    ) u_mult (
        .clk_i         (clk_i),
        .multiplicand_i(frame_q.recip),
        .multiplier_i  (operand_q[m]),
        .product_o     (product[m])
    );

    sl_norm_clamp #(
        .PRODUCT_W(ProductW),
        .AMOUNT_W (AmountW),
        .FEAT_W   (FeatW)
    ) u_clamp (
        .product_i(product[m]),
        .left_i   (route_delay_q[MultLatency-1][m].left),
        .drop_i   (route_delay_q[MultLatency-1][m].drop),
        .feature_o(row_features[m])
    );
  end

  // STAGING AND OUTPUT
  logic [Rows-2:0][Mults-1:0][FeatW-1:0] staging_q;
  sl_types #(CFG)::feat_t features;
  sl_types #(CFG)::feat_t features_q;

  for (genvar q = 0; q < Rows - 1; q++) begin : g_staging
    always_ff @(posedge clk_i) begin
      if (cycle == slot_cycle(CycClamp + q)) begin
        staging_q[q] <= row_features;
      end
    end
  end

  always_comb begin
    features.ctx = frame_q.ctx;
    for (int unsigned q = 0; q < Rows; q++) begin
      for (int unsigned t = 0; t < CFG.num_tiles; t++) begin
        for (int unsigned x = 0; x < Columns; x++) begin
          if (q == Rows - 1) begin
            features.feat[(t*Rows+q)*Columns+x] = row_features[t*Columns+x];
          end else begin
            features.feat[(t*Rows+q)*Columns+x] = staging_q[q][t*Columns+x];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cycle == FeaturesCycle) begin
      features_q <= features;
    end
  end

  assign features_o = features_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CycFeatures - CycAligned == 13)
    else $error("sl_unpack_norm: features must leave 14 cycles after aligned_i arrives");
    assert (CycOperand + Rows - 1 < CycAligned + SlotCycles)
    else $error("sl_unpack_norm: the last row is read after aligned_i changes");
    assert (CFG.seq_w == SeqW && CFG.bx_w == BxW)
    else $error("sl_unpack_norm: timebase and context widths are fixed by the package");
  end

  logic [2:0] switch_q;
  logic [ShiftW-1:0] shadow_scale_q;
  logic switch_majority;

  always_ff @(posedge clk_i) begin
    switch_q <= cfg_switch_i;
    shadow_scale_q <= fcfg_i.norm_scale;
  end

  assign switch_majority = (cfg_switch_i[0] && cfg_switch_i[1]) ||
      (cfg_switch_i[1] && cfg_switch_i[2]) || (cfg_switch_i[0] && cfg_switch_i[2]);

  for (genvar copy = 0; copy < 3; copy++) begin : g_scale_check
    a_switch_loads :
    assert property (@(posedge clk_i) disable iff (!rst_ni[copy])
      switch_q[copy] |-> scale_copies[copy] == shadow_scale_q);
  end

  // A single copy can pulse out of turn after an upset, so the check uses the majority.
  a_switch_cycle :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    switch_majority |-> cycle == SwitchCycle);
  a_features_held :
  assert property (@(posedge clk_i) cycle != FeaturesCycle |=> $stable(features_o));
  a_recip_range :
  assert property (@(posedge clk_i) recip >= RecipMin && recip <= RecipMax);
`endif

endmodule
