// Multiplier array with weight rings, computing the convolution and dense layers of the encoder.
module sl_mac_array
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions are disabled while any copy is in reset.
    input  logic                    [2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          rst_vote_ni,
    input  sl_types#(CFG)::feat_t         features_i,
    input  sl_tick_t                [2:0] tick_i,
    input  sl_slot_e                [2:0] slot_i,
    input  logic                    [2:0] cfg_switch_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the convolution biases and shift are kept here.
    input  sl_types#(CFG)::fcfg_t         fcfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  sl_types#(CFG)::wbus_t         wbus_i,
    output sl_types#(CFG)::acc_t          acc_o,
    output sl_types#(CFG)::repair_t       repair_o,
    output sl_evt_t                       evt_o
);

  localparam int unsigned Lanes = CFG.num_lanes;
  localparam int unsigned LanesPerWord = CFG.lanes_per_word;
  localparam int unsigned Groups = CFG.wgroups;
  localparam int unsigned Depth = CFG.ring_depth;
  localparam int unsigned Tiles = CFG.num_tiles;
  localparam int unsigned Filters = CFG.num_filters;
  localparam int unsigned Pairs = Tiles * Filters;
  localparam int unsigned Latents = CFG.num_latent;
  localparam int unsigned ConvCycles = CFG.conv_cycles;
  localparam int unsigned DenseCycles = Depth - ConvCycles;
  localparam int unsigned DenseWidth = CFG.dense_width;
  localparam int unsigned Side = 4;  // tile rows and columns
  localparam int unsigned Kernel = 3;
  localparam int unsigned Taps = Kernel * Kernel;
  localparam int unsigned ConvLanes = Pairs * Taps;
  localparam int unsigned PosW = $clog2(ConvCycles);
  localparam int unsigned StepW = $clog2(DenseCycles);
  localparam int unsigned DenseSumW = ProdW + $clog2(DenseWidth);
  localparam int unsigned GroupBits = $clog2(Groups);

  // MAC cycles of the pipeline steps, counted from the operand select
  localparam int unsigned SumLag = 3;  // tree sum register readable
  localparam int unsigned WriteLag = 5;  // activation written at the end of this cycle
  localparam int unsigned AccFirst = ConvCycles + SumLag;
  localparam int unsigned OutLoad = (AccFirst + DenseCycles) % Depth;
  localparam int unsigned CtxLoad = ConvCycles;
  localparam logic [CycleW-1:0] LastCycle = CycleW'(CFG.slot_cycles - 1);

  typedef struct packed {
    logic [Pairs-1:0][BiasW-1:0] bias;
    logic [ShiftW-1:0] shift;
  } conv_cfg_t;

  typedef enum logic [1:0] {
    SwitchIdle,
    SwitchArmed,  // cfg_switch seen in cycle 0 of x_0
    SwitchReady   // loads at MAC cycle 0 of slot M(x_0 + 1)
  } switch_e;

  // TIMEBASE VOTE
  sl_tick_t tick;
  logic [CycleW-1:0] cyc_next;
  logic [CycleW-1:0] mac_next;
  logic bank_next;

  /* verilator lint_off PINCONNECTEMPTY */
  // Timebase upsets are counted by the timing unit.
  sl_voter #(
      .WIDTH($bits(sl_tick_t))
  ) u_tick_vote (
      .in_i      (tick_i),
      .out_o     (tick),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // PHASE STROBES
  // Decoded one cycle ahead from the voted timebase and registered. The bank
  // select and the MAC cycle each steer two frames in one cycle, so they are
  // triplicated and voted at their point of use. The other strobes have
  // copies per lane group and per tile to keep the fan-out of each flop small.
  logic [CycleW-1:0] mac_q;  // voted MAC cycle
  logic bank_q;  // voted crossing parity, selects the write bank
  logic [Groups-1:0] lane_conv_q;
  logic [Tiles-1:0][PosW-1:0] window_pos_q;
  logic [StepW-1:0] dense_step_q;
  logic act_we_q;
  logic [PosW-1:0] act_pos_q;
  logic acc_first_q;
  logic mac_mismatch;
  logic bank_mismatch;

  assign cyc_next = (tick.cyc == LastCycle) ? '0 : tick.cyc + CycleW'(1);
  assign mac_next = (cyc_next >= CycMac0) ? cyc_next - CycMac0 :
      cyc_next + CycleW'(CFG.slot_cycles) - CycMac0;
  assign bank_next = tick.seq[0] ^ (cyc_next == '0);

  /* verilator lint_off PINCONNECTEMPTY */
  // The copies load every cycle and are only needed through the vote.
  sl_tmr_reg #(
      .WIDTH(CycleW)
  ) u_mac_cycle (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: mac_next}),
      .q_o       (mac_q),
      .copies_o  (),
      .mismatch_o(mac_mismatch)
  );

  sl_tmr_reg #(
      .WIDTH(1)
  ) u_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: bank_next}),
      .q_o       (bank_q),
      .copies_o  (),
      .mismatch_o(bank_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    lane_conv_q <= {Groups{mac_next < CycleW'(ConvCycles)}};
    window_pos_q <= {Tiles{mac_next[PosW-1:0]}};
    dense_step_q <= (mac_next >= CycleW'(ConvCycles)) ? StepW'(mac_next - CycleW'(ConvCycles)) : '0;
    act_we_q <= (mac_next >= CycleW'(WriteLag)) && (mac_next < CycleW'(WriteLag + ConvCycles));
    act_pos_q <= PosW'(mac_next - CycleW'(WriteLag));
    acc_first_q <= (mac_next == CycleW'(AccFirst));
  end

  // CONFIGURATION SWITCH
  // cfg_switch pulses in cycle 0 of x_0, while the frame read in x_0 - 1
  // still uses the shift up to cycle 3 of x_0 + 1. The copy therefore loads
  // at the second MAC cycle 0 after the pulse, cycle 7 of x_0 + 1.
  logic mac0;
  logic [2:0][1:0] switch_d;
  logic [1:0] switch_vote;
  switch_e switch_q;
  logic switch_mismatch;
  logic apply;
  logic [2:0][$bits(conv_cfg_t)-1:0] cfg_d;
  conv_cfg_t cfg_q;
  logic cfg_mismatch;

  assign switch_q = switch_e'(switch_vote);

  // The voted cycle is used here, so an upset in one timebase copy is not
  // counted again as a mismatch of this unit.
  assign mac0 = (tick.cyc == CycMac0);
  assign apply = (switch_q == SwitchReady) && mac0;

  for (genvar k = 0; k < 3; k++) begin : g_switch
    assign cfg_d[k] = apply ? {fcfg_i.conv_bias, fcfg_i.conv_shift} : cfg_q;

    always_comb begin
      switch_d[k] = switch_q;
      if (cfg_switch_i[k]) begin
        switch_d[k] = SwitchArmed;
      end else if (mac0) begin
        if (switch_q == SwitchArmed) begin
          switch_d[k] = SwitchReady;
        end else if (switch_q == SwitchReady) begin
          switch_d[k] = SwitchIdle;
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The copies are only needed through the vote.
  sl_tmr_reg #(
      .WIDTH(2),
      .RESET_VALUE(SwitchIdle)
  ) u_switch (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (switch_d),
      .q_o       (switch_vote),
      .copies_o  (),
      .mismatch_o(switch_mismatch)
  );

  sl_tmr_reg #(
      .WIDTH($bits(conv_cfg_t)),
      .RESET_VALUE('0)
  ) u_cfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (cfg_d),
      .q_o       (cfg_q),
      .copies_o  (),
      .mismatch_o(cfg_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WEIGHT RINGS
  logic [Lanes-1:0][WeightW-1:0] weight;
  logic [Groups-1:0] group_fail;

  for (genvar q = 0; q < Groups; q++) begin : g_ring
    localparam int unsigned First = q * LanesPerWord;
    localparam int unsigned Count = (Lanes - First < LanesPerWord) ? Lanes - First : LanesPerWord;

    sl_weight_ring #(
        .CFG  (CFG),
        .GROUP(q),
        .LANES(Count)
    ) u_ring (
        .clk_i   (clk_i),
        .wbus_i  (wbus_i),
        .weight_o(weight[First+:Count]),
        .fail_o  (group_fail[q])
    );
  end

  // CONVOLUTION WINDOWS
  // Nine values per tile, f[t][2oy+dy][2ox+dx] for position j = 2oy+ox,
  // zero in the padding row and column.
  logic [Tiles-1:0][Taps-1:0][ActW-1:0] window;

  always_comb begin
    for (int t = 0; t < Tiles; t++) begin
      for (int tap = 0; tap < Taps; tap++) begin
        window[t][tap] = '0;
        for (int j = 0; j < ConvCycles; j++) begin
          int row;
          int col;
          row = 2 * (j >> 1) + tap / Kernel;
          col = 2 * (j & 1) + tap % Kernel;
          if (32'(window_pos_q[t]) == j && row < Side && col < Side) begin
            window[t][tap] = features_i.feat[Side*Side*t+Side*row+col];
          end
        end
      end
    end
  end

  // DENSE OPERANDS
  logic [DenseWidth-1:0][ActW-1:0] dense_act;
  logic [Pairs-1:0][ActW-1:0] conv_act;

  sl_act_buffer #(
      .CFG(CFG)
  ) u_act_buffer (
      .clk_i  (clk_i),
      .we_i   (act_we_q),
      .wbank_i(bank_q),
      .wpos_i (act_pos_q),
      .wdata_i(conv_act),
      .rbank_i(!bank_q),
      .rstep_i(dense_step_q),
      .rdata_o(dense_act)
  );

  // LANES
  logic [Lanes-1:0][ProdW-1:0] prod;

  for (genvar n = 0; n < Lanes; n++) begin : g_lane
    logic [ActW-1:0] lane_conv_act;

    if (n < ConvLanes) begin : g_conv
      assign lane_conv_act = window[n/(Filters*Taps)][n%Taps];
    end else begin : g_idle
      assign lane_conv_act = '0;
    end

    sl_mac_lane u_lane (
        .clk_i      (clk_i),
        .conv_i     (lane_conv_q[n/LanesPerWord]),
        .conv_act_i (lane_conv_act),
        .dense_act_i(dense_act[n%DenseWidth]),
        .weight_i   (weight[n]),
        .prod_o     (prod[n])
    );
  end

  // CONVOLUTION SUMS
  logic [Pairs-1:0][ConvAccW-1:0] conv_sum;
  // Sum of pair 8t+k at position j, readable in MAC cycle j + 3
  logic [Pairs-1:0][ConvAccW-1:0] conv_sum_q  /*verilator public_flat_rd*/;

  for (genvar p = 0; p < Pairs; p++) begin : g_conv_tree
    sl_mac_tree #(
        .NUM_IN(Taps),
        .IN_W  (ProdW),
        .SUM_W (ConvAccW)
    ) u_tree (
        .rows_i(prod[Taps*p+:Taps]),
        .sum_o (conv_sum[p])
    );
  end

  always_ff @(posedge clk_i) begin
    conv_sum_q <= conv_sum;
  end

  // CONVOLUTION REQUANTIZATION
  sl_conv_requant #(
      .CFG(CFG)
  ) u_requant (
      .clk_i  (clk_i),
      .sum_i  (conv_sum_q),
      .bias_i (cfg_q.bias),
      .shift_i(cfg_q.shift),
      .act_o  (conv_act)
  );

  // DENSE SUMS AND ACCUMULATORS
  logic [Latents-1:0][DenseSumW-1:0] dense_sum;
  logic [Latents-1:0][DenseSumW-1:0] dense_sum_q;
  logic [Latents-1:0][DenseAccW-1:0] acc_q;

  for (genvar g = 0; g < Latents; g++) begin : g_dense_tree
    sl_mac_tree #(
        .NUM_IN(DenseWidth),
        .IN_W  (ProdW),
        .SUM_W (DenseSumW)
    ) u_tree (
        .rows_i(prod[DenseWidth*g+:DenseWidth]),
        .sum_o (dense_sum[g])
    );
  end

  always_ff @(posedge clk_i) begin
    dense_sum_q <= dense_sum;
    for (int g = 0; g < Latents; g++) begin
      acc_q[g] <= (acc_first_q ? '0 : acc_q[g]) + DenseAccW'($signed(dense_sum_q[g]));
    end
  end

  // PARITY FAILURES AND REPAIR
  logic any_fail;
  logic [GroupBits-1:0] fail_group;
  logic fail_q;  // failure in the previous MAC cycle
  sl_types #(CFG)::repair_t repair_q;

  assign any_fail = |group_fail;

  always_comb begin
    fail_group = '0;
    for (int q = Groups - 1; q >= 0; q--) begin
      if (group_fail[q]) begin
        fail_group = GroupBits'(q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fail_q <= any_fail;
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      repair_q <= '0;
    end else begin
      repair_q.valid <= tick.run && any_fail;
      repair_q.group <= fail_group;
    end
  end

  assign repair_o = repair_q;

  // FRAME CONTEXT
  // The convolution slot state and weight errors are gathered in MAC cycles
  // 0 to 3, the context is taken in cycle 4 while features_i still holds the
  // frame, and the dense slot and errors are added one slot later. The slot
  // state taken in cycle 0 is the convolution slot of one frame and the dense
  // slot of another, so it is triplicated with voter feedback.
  logic [1:0] slot_vote;
  logic [1:0] conv_slot_next;
  logic [1:0] conv_slot_q;  // voted
  logic conv_slot_mismatch;
  logic conv_err_q;
  sl_ctx_t conv_ctx_q;
  sl_ctx_t dense_ctx_q;
  sl_types #(CFG)::acc_t acc_out_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // Slot upsets are counted by the timing unit.
  sl_voter #(
      .WIDTH(2)
  ) u_slot_vote (
      .in_i      (slot_i),
      .out_o     (slot_vote),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  function automatic logic [1:0] merge_slot(input logic [1:0] conv_slot,
                                            input logic [1:0] dense_slot);
    if (conv_slot == SlotUnloaded || dense_slot == SlotUnloaded) begin
      return SlotUnloaded;
    end
    if (conv_slot == SlotReload || dense_slot == SlotReload) begin
      return SlotReload;
    end
    return dense_slot;
  endfunction

  assign conv_slot_next = (mac_q == '0) ? slot_vote : conv_slot_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // The copies are only needed through the vote.
  sl_tmr_reg #(
      .WIDTH(2),
      .RESET_VALUE(SlotUnloaded)
  ) u_conv_slot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: conv_slot_next}),
      .q_o       (conv_slot_q),
      .copies_o  (),
      .mismatch_o(conv_slot_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    conv_err_q <= (mac_q == CycleW'(1)) ? fail_q : conv_err_q || fail_q;

    if (mac_q == CycleW'(CtxLoad)) begin
      conv_ctx_q <= features_i.ctx;
      conv_ctx_q.weight_err <= features_i.ctx.weight_err || conv_err_q || fail_q;
      conv_ctx_q.slot <= conv_slot_q;
      dense_ctx_q <= conv_ctx_q;
      dense_ctx_q.slot <= merge_slot(conv_ctx_q.slot, conv_slot_q);
    end else if (mac_q > CycleW'(CtxLoad) || mac_q == '0) begin
      dense_ctx_q.weight_err <= dense_ctx_q.weight_err || fail_q;
    end

    if (mac_q == CycleW'(OutLoad)) begin
      acc_out_q.acc <= acc_q;
      acc_out_q.ctx <= dense_ctx_q;
    end
  end

  assign acc_o = acc_out_q;

  // EVENTS
  // The copies of the phase strobes and of the slot state leave reset up to a
  // cycle apart and disagree until the last one has loaded, so their
  // mismatches are counted from the third cycle on.
  logic tmr_evt_q;
  logic [1:0] released_q;
  logic strobe_mismatch;

  assign strobe_mismatch = mac_mismatch || bank_mismatch || conv_slot_mismatch;

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      tmr_evt_q  <= 1'b0;
      released_q <= '0;
    end else begin
      tmr_evt_q  <= cfg_mismatch || switch_mismatch || (strobe_mismatch && released_q[1]);
      released_q <= {released_q[0], 1'b1};
    end
  end

  always_comb begin
    evt_o = '0;
    evt_o[EvTmrMac] = tmr_evt_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Lanes <= Groups * LanesPerWord && ConvLanes <= Lanes)
    else $error("sl_mac_array: lanes do not match the weight groups");
    assert (DenseWidth * Latents <= Lanes && DenseWidth * DenseCycles >= Pairs * ConvCycles)
    else $error("sl_mac_array: dense layer does not fit the lanes");
    assert (CFG.seq_w == SeqW && CFG.bx_w == BxW)
    else $error("sl_mac_array: timebase and context widths are fixed by the package");
  end

  a_switch_state :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) switch_vote != 2'd3);
  a_repair_group :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    repair_o.valid |-> 32'(repair_o.group) < Groups);
  a_repair_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !$isunknown(repair_o.valid));
  a_mac_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) tick.run && $past(
      tick.run
  ) |-> 32'(mac_q) < Depth);
  a_step_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) tick.run && $past(
      tick.run
  ) |-> 32'(dense_step_q) < DenseCycles);
  a_switch_spacing :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    cfg_switch_i[0] |-> switch_q == SwitchIdle);
`endif

endmodule
