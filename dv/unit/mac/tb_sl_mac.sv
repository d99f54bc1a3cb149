// Self-checking testbench of the MAC array against a model of the encoder arithmetic.
`timescale 1ns / 1ps
module tb_sl_mac;
  import sl_pkg::*;

  // CONFIGURATION
  // A build for a reduced layout size passes its CFG in SL_TB_CFG.
`ifdef SL_TB_CFG
  localparam sl_cfg_t CFG = `SL_TB_CFG;
`else
  localparam sl_cfg_t CFG = SL_CFG;
`endif
  localparam int Lanes = int'(CFG.num_lanes);
  localparam int Groups = int'(CFG.wgroups);
  localparam int LanesPerWord = int'(CFG.lanes_per_word);
  localparam int GroupBits = $clog2(Groups);
  localparam int Depth = int'(CFG.ring_depth);
  localparam int ConvCycles = int'(CFG.conv_cycles);
  localparam int Filters = int'(CFG.num_filters);
  localparam int Tiles = int'(CFG.num_tiles);
  localparam int Pairs = int'(CFG.num_tiles * CFG.num_filters);
  localparam int Side = 4;  // tile rows and columns
  localparam int Kernel = 3;
  localparam int Taps = Kernel * Kernel;
  localparam int Latents = int'(CFG.num_latent);
  localparam int Width = int'(CFG.dense_width);
  localparam int Acts = Pairs * ConvCycles;
  localparam int Channels = int'(CFG.num_links * CFG.chan_per_link);
  localparam int Words = Depth * Groups;
  localparam int Products = Pairs * Taps * ConvCycles + Latents * Acts;  // per slot, all weights set
  localparam int Hist = 16;  // records kept per slot and per frame

  typedef sl_types#(CFG)::feat_t feat_t;
  typedef sl_types#(CFG)::fcfg_t fcfg_t;
  typedef sl_types#(CFG)::wbus_t wbus_t;
  typedef sl_types#(CFG)::acc_t acc_t;
  typedef sl_types#(CFG)::repair_t repair_t;

  typedef enum int {
    FeatRandom,
    FeatZero,
    FeatFull
  } feat_mode_e;

  typedef struct {
    int bias[Pairs];
    int shift;
  } conv_cfg_t;

  // DUT
  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  logic rst_vote_n;

  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);
  feat_t features;
  sl_tick_t [2:0] tick;
  sl_slot_e [2:0] slot;
  logic [2:0] cfg_switch;
  fcfg_t fcfg;
  wbus_t wbus;
  acc_t acc;
  repair_t repair;
  sl_evt_t evt;

  always #1 clk = ~clk;

  sl_mac_array #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_vote_ni (rst_vote_n),
      .features_i  (features),
      .tick_i      (tick),
      .slot_i      (slot),
      .cfg_switch_i(cfg_switch),
      .fcfg_i      (fcfg),
      .wbus_i      (wbus),
      .acc_o       (acc),
      .repair_o    (repair),
      .evt_o       (evt)
  );

  // RING UPSETS
  // Ring word p of a lane is the head p cycles from now.
  int   flip_group = -1;
  int   flip_lane;
  int   flip_pos;
  int   flip_bit;
  int   cfg_flip_bit = -1;
  event flip_ev;

  for (genvar q = 0; q < Groups; q++) begin : g_flip
    always @(flip_ev) begin
      if (flip_group == q) begin
        u_dut.g_ring[q].u_ring.ring_q[flip_lane][flip_pos][flip_bit] =
            ~u_dut.g_ring[q].u_ring.ring_q[flip_lane][flip_pos][flip_bit];
      end
    end
  end

  always @(flip_ev) begin
    if (cfg_flip_bit >= 0) begin
      u_dut.u_cfg.g_copy[1].copy_q[cfg_flip_bit] = ~u_dut.u_cfg.g_copy[1].copy_q[cfg_flip_bit];
    end
  end

  // FLOP UPSETS
  // One bit of a MAC flop is inverted in the middle of a cycle, after the
  // inputs of that cycle are driven. The first targets are the copies of the
  // triplicated strobes, the others single flops.
  typedef enum int {
    FfBank,
    FfMacCycle,
    FfConvSlot,
    FfLaneConv,
    FfWindowPos,
    FfDenseStep,
    FfActWe,
    FfActPos,
    FfAccFirst,
    FfConvErr,
    FfFail,
    FfConvCtx,
    FfDenseCtx,
    FfAccOut,
    FfActQ,
    FfWeightQ,
    FfProdQ,
    FfConvSum,
    FfDenseSum,
    FfAcc,
    FfBiased,
    FfScaled,
    FfActMem,
    FfNone
  } ff_target_e;

  localparam int FfTargets = int'(FfNone);
  localparam int FfFirstSingle = int'(FfLaneConv);
  localparam int PosW = $clog2(ConvCycles);
  localparam int StepW = $clog2(Depth - ConvCycles);
  localparam int DenseSumW = ProdW + $clog2(Width);

  ff_target_e ff_target = FfNone;
  int ff_copy;  // copy of a triplicated strobe, or bank of the activation buffer
  int ff_index;  // lane, group, tile, pair, latent or buffer entry
  int ff_bit;
  logic ff_before;
  logic ff_after;
  bit ff_done;
  event ff_ev;

  // FLIP TARGETS
  `define SL_FF_FLIP(target) \
  begin \
    ff_before = target; \
    target = ~target; \
    ff_after = target; \
    ff_done = 1'b1; \
  end

  // Copies of the bank select, the MAC cycle and the convolution slot state
  for (genvar k = 0; k < 3; k++) begin : g_ff_copy
    always @(ff_ev) begin
      if (ff_copy == k) begin
        case (ff_target)
          FfBank: `SL_FF_FLIP(u_dut.u_bank.g_copy[k].copy_q)
          FfMacCycle: `SL_FF_FLIP(u_dut.u_mac_cycle.g_copy[k].copy_q[ff_bit])
          FfConvSlot: `SL_FF_FLIP(u_dut.u_conv_slot.g_copy[k].copy_q[ff_bit])
          default: ;
        endcase
      end
    end
  end

  // Operand and product registers of one lane
  for (genvar n = 0; n < Lanes; n++) begin : g_ff_lane
    always @(ff_ev) begin
      if (ff_index == n) begin
        case (ff_target)
          FfActQ: `SL_FF_FLIP(u_dut.g_lane[n].u_lane.act_q[ff_bit])
          FfWeightQ: `SL_FF_FLIP(u_dut.g_lane[n].u_lane.weight_q[ff_bit])
          FfProdQ: `SL_FF_FLIP(u_dut.g_lane[n].u_lane.prod_q[ff_bit])
          default: ;
        endcase
      end
    end
  end

  // Strobes, context, tree and requantization registers, activation buffer
  always @(ff_ev) begin
    case (ff_target)
      FfLaneConv: `SL_FF_FLIP(u_dut.lane_conv_q[ff_index])
      FfWindowPos: `SL_FF_FLIP(u_dut.window_pos_q[ff_index][ff_bit])
      FfDenseStep: `SL_FF_FLIP(u_dut.dense_step_q[ff_bit])
      FfActWe: `SL_FF_FLIP(u_dut.act_we_q)
      FfActPos: `SL_FF_FLIP(u_dut.act_pos_q[ff_bit])
      FfAccFirst: `SL_FF_FLIP(u_dut.acc_first_q)
      FfConvErr: `SL_FF_FLIP(u_dut.conv_err_q)
      FfFail: `SL_FF_FLIP(u_dut.fail_q)
      FfConvCtx: `SL_FF_FLIP(u_dut.conv_ctx_q[ff_bit])
      FfDenseCtx: `SL_FF_FLIP(u_dut.dense_ctx_q[ff_bit])
      FfAccOut: `SL_FF_FLIP(u_dut.acc_out_q[ff_bit])
      FfConvSum: `SL_FF_FLIP(u_dut.conv_sum_q[ff_index][ff_bit])
      FfDenseSum: `SL_FF_FLIP(u_dut.dense_sum_q[ff_index][ff_bit])
      FfAcc: `SL_FF_FLIP(u_dut.acc_q[ff_index][ff_bit])
      FfBiased: `SL_FF_FLIP(u_dut.u_requant.biased_q[ff_index][ff_bit])
      FfScaled: `SL_FF_FLIP(u_dut.u_requant.scaled_q[ff_index][ff_bit])
      FfActMem: `SL_FF_FLIP(u_dut.u_act_buffer.bank_q[ff_copy][ff_index][ff_bit])
      default: ;
    endcase
  end

  `undef SL_FF_FLIP

  // MODEL STATE
  int errors = 0;
  int wconv[Pairs][Taps];
  int wdense[Latents][Acts];
  logic [WordW-1:0] sram[Words];
  bit load_pend[Depth][Groups];
  bit rep_pend[Depth];
  int rep_group[Depth];

  logic [RingWordW-1:0] mring[Lanes][Depth];  // entry = absolute cycle mod 11
  bit mknown[Lanes][Depth];

  int used_w[Hist][Lanes][Depth];
  bit used_known[Hist][Depth];
  bit fail_rec[Hist][Depth];
  int slot_state[Hist];

  logic [FeatW-1:0] feat_rec[Hist][Channels];
  sl_ctx_t ctx_rec[Hist];
  conv_cfg_t cfg_rec[Hist];

  conv_cfg_t cfg_prev;
  conv_cfg_t cfg_cur;
  int switch_x0 = 0;

  // Timebase
  longint tabs = 0;  // cycles since time zero, selects the ring entry
  bit running = 1'b0;
  bit in_reset = 1'b1;
  int cyc = 0;
  int xing = 100;  // crossing count, not reset, so records never see a negative index
  int x_start = 100;

  // Scenario controls
  feat_mode_e feat_mode = FeatRandom;
  int slot_fixed = -1;  // -1 gives a random slot state per crossing
  bit corrupt_copies = 1'b0;
  bit measure_util = 1'b0;

  // Flip trials: frames that differ from the model while a trial runs are
  // gathered here instead of failing, and counted when it ends.
  bit trial_on = 1'b0;
  bit trial_frames[int];
  int ff_trials[FfTargets];
  int ff_one[FfTargets];  // trials that spoiled one frame
  int ff_many[FfTargets];  // trials that spoiled more than one
  int ff_most[FfTargets];  // most frames spoiled by one trial

  // Expected values carried to the next cycle
  bit exp_rep_known = 1'b1;
  bit exp_rep_valid = 1'b0;
  int exp_rep_group = 0;
  bit exp_evt = 1'b0;
  acc_t exp_acc;
  bit exp_acc_valid = 1'b0;

  // Coverage counts
  int frames_checked = 0;
  int conv_checked = 0;
  int werr_frames = 0;
  int repairs_checked = 0;
  int slot_kinds_seen[4];
  int util_products = 0;
  int util_weighted = 0;
  int util_lane_cycles = 0;
  logic [Lanes-1:0] weight_live;

  for (genvar n = 0; n < Lanes; n++) begin : g_probe
    assign weight_live[n] = u_dut.g_lane[n].u_lane.weight_q != '0;
  end

  // WEIGHT SETS
  function automatic int layout_weight(int n, int m);
    int d;
    int g;
    int i;
    if (m < ConvCycles) begin
      return (n < Pairs * Taps) ? wconv[n/Taps][n%Taps] : 0;
    end
    d = m - ConvCycles;
    g = n / Width;
    i = n % Width;
    return (g < Latents && Width * d + i < Acts) ? wdense[g][Width*d+i] : 0;
  endfunction

  function automatic void build_sram();
    for (int m = 0; m < Depth; m++) begin
      for (int q = 0; q < Groups; q++) begin
        logic [WordW-1:0] word;
        word = '0;
        for (int b = 0; b < LanesPerWord; b++) begin
          int n;
          n = LanesPerWord * q + b;
          if (n < Lanes) word[WeightW*b+:WeightW] = WeightW'(layout_weight(n, m));
        end
        sram[Groups*m+q] = word;
      end
    end
  endfunction

  // kind 0 random, 1 extreme -32/31, 2 all 31
  function automatic void make_weights(int kind);
    for (int p = 0; p < Pairs; p++) begin
      for (int tap = 0; tap < Taps; tap++) begin
        wconv[p][tap] = pick_weight(kind);
      end
    end
    for (int g = 0; g < Latents; g++) begin
      for (int i = 0; i < Acts; i++) begin
        wdense[g][i] = pick_weight(kind);
      end
    end
    build_sram();
  endfunction

  function automatic int pick_weight(int kind);
    case (kind)
      0: return $urandom_range(63) - 32;
      1: return ($urandom_range(1) == 1) ? 31 : -32;
      default: return 31;
    endcase
  endfunction

  function automatic void start_load();
    for (int m = 0; m < Depth; m++) begin
      for (int q = 0; q < Groups; q++) begin
        load_pend[m][q] = 1'b1;
      end
    end
  endfunction

  function automatic bit load_busy();
    for (int m = 0; m < Depth; m++) begin
      for (int q = 0; q < Groups; q++) begin
        if (load_pend[m][q]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // REFERENCE ARITHMETIC
  function automatic int rshift(int v, int n);
    if (n == 0) return v;
    return (v + (1 << (n - 1))) >>> n;
  endfunction

  function automatic int window_value(int x, int t, int j, int tap);
    int row;
    int col;
    row = 2 * (j / 2) + tap / Kernel;
    col = 2 * (j % 2) + tap % Kernel;
    if (row >= Side || col >= Side) return 0;
    return int'(feat_rec[x%Hist][Side*Side*t+Side*row+col]);
  endfunction

  function automatic int conv_acc(int x, int p, int j);
    int sum;
    int s;
    s   = (x + 1) % Hist;
    sum = 0;
    for (int tap = 0; tap < Taps; tap++) begin
      sum += window_value(x, p / Filters, j, tap) * used_w[s][Taps*p+tap][j];
    end
    return sum;
  endfunction

  function automatic int merge_slot(int conv_slot, int dense_slot);
    if (conv_slot == SlotUnloaded || dense_slot == SlotUnloaded) return SlotUnloaded;
    if (conv_slot == SlotReload || dense_slot == SlotReload) return SlotReload;
    return dense_slot;
  endfunction

  function automatic bit conv_known(int x, int j);
    return x >= x_start && used_known[(x+1)%Hist][j];
  endfunction

  function automatic bit frame_known(int x);
    if (x < x_start) return 1'b0;
    for (int m = 0; m < ConvCycles; m++) begin
      if (!used_known[(x+1)%Hist][m]) return 1'b0;
    end
    for (int m = ConvCycles; m < Depth; m++) begin
      if (!used_known[(x+2)%Hist][m]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic acc_t expected_frame(int x);
    acc_t result;
    int act[Acts];
    int s2;
    bit werr;
    s2 = (x + 2) % Hist;
    for (int p = 0; p < Pairs; p++) begin
      for (int j = 0; j < ConvCycles; j++) begin
        int v;
        v = conv_acc(x, p, j) + cfg_rec[x%Hist].bias[p];
        if (v < 0) v = 0;
        v = rshift(v, cfg_rec[x%Hist].shift);
        act[ConvCycles*Filters*(p/Filters)+ConvCycles*(p%Filters)+j] = (v > 255) ? 255 : v;
      end
    end
    for (int g = 0; g < Latents; g++) begin
      int z;
      z = 0;
      for (int d = 0; d < Depth - ConvCycles; d++) begin
        for (int i = 0; i < Width; i++) begin
          if (Width * d + i < Acts) begin
            z += act[Width*d+i] * used_w[s2][Width*g+i][ConvCycles+d];
          end
        end
      end
      result.acc[g] = DenseAccW'(z);
    end
    werr = ctx_rec[x%Hist].weight_err;
    for (int m = 0; m < ConvCycles; m++) werr |= fail_rec[(x+1)%Hist][m];
    for (int m = ConvCycles; m < Depth; m++) werr |= fail_rec[s2][m];
    result.ctx = ctx_rec[x%Hist];
    result.ctx.weight_err = werr;
    result.ctx.slot = 2'(merge_slot(slot_state[(x+1)%Hist], slot_state[s2]));
    return result;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("FAIL %s (crossing %0d cycle %0d)", what, xing, cyc);
  endfunction

  // A result of frame x differs from the model
  function automatic void spoiled(int x, string what);
    if (trial_on) trial_frames[x] = 1'b1;
    else fail(what);
  endfunction

  // ONE CYCLE
  // Runs between clock edges: checks the outputs of this cycle, then drives
  // the inputs and updates the model for the edge that ends it.
  task automatic do_cycle();
    int slot_x;
    int mac;
    int frame_x;
    int e;
    int bus_group;
    logic [RingWordW-1:0] bus_word[LanesPerWord];
    bit any_fail;
    int low_group;
    bit known;
    logic [63:0] raw;

    slot_x = (cyc >= 7) ? xing : xing - 1;
    mac = (cyc >= 7) ? cyc - 7 : cyc + 4;

    // OUTPUT CHECKS
    if (in_reset) begin
      if (repair.valid !== 1'b0) fail("repair_o valid during reset");
      if (evt !== '0) fail("evt_o during reset");
    end else begin
      if (exp_rep_known) begin
        if (repair.valid !== exp_rep_valid || (exp_rep_valid && repair.group !== GroupBits'(exp_rep_group))) begin
          fail($sformatf(
               "repair_o %b/%0d expected %b/%0d",
               repair.valid,
               repair.group,
               exp_rep_valid,
               exp_rep_group
               ));
        end
        if (exp_rep_valid) repairs_checked++;
      end
      if (evt !== (exp_evt ? sl_evt_t'(1 << EvTmrMac) : '0)) begin
        fail($sformatf("evt_o %h expected tmr %b", evt, exp_evt));
      end
    end
    exp_evt = 1'b0;

    if (running && !in_reset) begin
      // Convolution sums of position j, MAC cycle j + 3 of slot M(x + 1)
      if (mac >= 3 && mac < 3 + ConvCycles && conv_known(slot_x - 1, mac - 3)) begin
        for (int p = 0; p < Pairs; p++) begin
          int want;
          want = conv_acc(slot_x - 1, p, mac - 3);
          if ($signed(u_dut.conv_sum_q[p]) !== want) begin
            spoiled(slot_x - 1, $sformatf(
                    "conv sum frame %0d pair %0d j %0d: %0d expected %0d",
                    slot_x - 1,
                    p,
                    mac - 3,
                    $signed(
                        u_dut.conv_sum_q[p]
                    ),
                    want
                    ));
          end
        end
        conv_checked++;
      end

      // Dense accumulators of frame x, crossing x + 4
      if (cyc == 0) begin
        exp_acc_valid = frame_known(xing - 4);
        if (exp_acc_valid) begin
          exp_acc = expected_frame(xing - 4);
          frames_checked++;
          if (exp_acc.ctx.weight_err && !ctx_rec[(xing-4)%Hist].weight_err) werr_frames++;
          slot_kinds_seen[exp_acc.ctx.slot]++;
        end
      end
      if (exp_acc_valid && acc !== exp_acc) begin
        for (int g = 0; g < Latents; g++) begin
          if (acc.acc[g] !== exp_acc.acc[g]) begin
            spoiled(xing - 4, $sformatf(
                    "frame %0d latent %0d: acc %0d expected %0d",
                    xing - 4,
                    g,
                    $signed(
                        acc.acc[g]
                    ),
                    $signed(
                        exp_acc.acc[g]
                    )
                    ));
          end
        end
        if (acc.ctx !== exp_acc.ctx) begin
          spoiled(xing - 4, $sformatf(
                  "frame %0d context %h expected %h (weight_err %b/%b slot %0d/%0d)",
                  xing - 4,
                  acc.ctx,
                  exp_acc.ctx,
                  acc.ctx.weight_err,
                  exp_acc.ctx.weight_err,
                  acc.ctx.slot,
                  exp_acc.ctx.slot
                  ));
        end
      end
    end

    // STORE MODEL: a repair named now is delivered at the same MAC cycle of the next slot
    if (running && !in_reset && repair.valid) begin
      rep_pend[(mac+Depth-1)%Depth]  = 1'b1;
      rep_group[(mac+Depth-1)%Depth] = int'(repair.group);
    end

    // TIMEBASE
    for (int k = 0; k < 3; k++) begin
      tick[k].cyc = CycleW'(running ? cyc : 0);
      tick[k].seq = SeqW'(running ? xing - x_start : 0);
      tick[k].run = running;
    end
    if (corrupt_copies && $urandom_range(5) == 0) begin
      tick[$urandom_range(2)] = sl_tick_t'(13'($urandom()));
    end

    // FEATURES, SLOT STATE, CONFIGURATION
    if (running) begin
      if (cyc == 0) begin
        slot_state[xing%Hist] = (slot_fixed >= 0) ? slot_fixed : $urandom_range(3);
      end
      if (cyc == 6) begin
        frame_x = xing - 1;
        for (int c = 0; c < Channels; c++) begin
          case (feat_mode)
            FeatZero: feat_rec[frame_x%Hist][c] = '0;
            FeatFull: feat_rec[frame_x%Hist][c] = '1;
            default:  feat_rec[frame_x%Hist][c] = 8'($urandom());
          endcase
        end
        raw = {$urandom(), $urandom()};
        ctx_rec[frame_x%Hist] = raw[$bits(sl_ctx_t)-1:0];
        ctx_rec[frame_x%Hist].weight_err = ($urandom_range(15) == 0);
        cfg_rec[frame_x%Hist] = (frame_x >= switch_x0) ? cfg_cur : cfg_prev;
      end
      frame_x = (cyc >= 6) ? xing - 1 : xing - 2;
      for (int c = 0; c < Channels; c++) features.feat[c] = feat_rec[frame_x%Hist][c];
      features.ctx = ctx_rec[frame_x%Hist];
      for (int k = 0; k < 3; k++) slot[k] = sl_slot_e'(slot_state[xing%Hist]);
      if (corrupt_copies && $urandom_range(3) == 0)
        slot[$urandom_range(2)] = sl_slot_e'(2'($urandom()));
    end else begin
      for (int c = 0; c < Channels; c++) features.feat[c] = 8'($urandom());
      slot = '0;
    end

    // WEIGHT BUS
    e = int'(tabs % Depth);
    bus_group = -1;
    if (running) begin
      if (rep_pend[mac]) begin
        bus_group = rep_group[mac];
        rep_pend[mac] = 1'b0;
      end else begin
        for (int q = Groups - 1; q >= 0; q--) begin
          if (load_pend[mac][q]) bus_group = q;
        end
        if (bus_group >= 0) load_pend[mac][bus_group] = 1'b0;
      end
    end
    wbus = '0;
    for (int b = 0; b < LanesPerWord; b++) begin
      logic [WeightW-1:0] w6;
      w6 = (bus_group >= 0) ? sram[Groups*mac+bus_group][WeightW*b+:WeightW] : WeightW'($urandom());
      bus_word[b] = {^w6, w6};
      wbus.word[b] = bus_word[b];
    end
    for (int k = 0; k < 3; k++) begin
      wbus.valid[k] = (bus_group >= 0);
      wbus.group[k] = (bus_group >= 0) ? GroupBits'(bus_group) :
          GroupBits'($urandom_range(Groups - 1));
    end
    if (corrupt_copies && $urandom_range(3) == 0) begin
      int k;
      k = $urandom_range(2);
      wbus.valid[k] = ~wbus.valid[k];
      wbus.group[k] = GroupBits'($urandom());
    end

    // RING MODEL
    any_fail = 1'b0;
    low_group = -1;
    known = 1'b1;
    for (int n = 0; n < Lanes; n++) begin
      logic [RingWordW-1:0] word;
      if (n / LanesPerWord == bus_group) begin
        mring[n][e] = bus_word[n%LanesPerWord];
        mknown[n][e] = 1'b1;
        word = mring[n][e];
      end else begin
        word = mring[n][e];
        if (!mknown[n][e]) begin
          known = 1'b0;
        end else if (^word) begin
          any_fail = 1'b1;
          if (low_group < 0) low_group = n / LanesPerWord;
        end
      end
      used_w[slot_x%Hist][n][mac] = int'($signed(word[5:0]));
    end
    used_known[slot_x%Hist][mac] = known && running;
    fail_rec[slot_x%Hist][mac] = any_fail;
    exp_rep_known = known || !running;
    exp_rep_valid = running && any_fail;
    exp_rep_group = low_group;

    // UTILIZATION
    if (measure_util && util_lane_cycles < Lanes * Depth) begin
      for (int n = 0; n < Lanes; n++) begin
        if (u_dut.prod[n] != '0) util_products++;
        if (weight_live[n]) util_weighted++;
      end
      util_lane_cycles += Lanes;
    end

    // NEXT CYCLE
    tabs++;
    if (running) begin
      cyc++;
      if (cyc == Depth) begin
        cyc = 0;
        xing++;
      end
    end
  endtask

  event cycle_done;

  always @(negedge clk) begin
    do_cycle();
    ->cycle_done;
  end

  task automatic run_crossings(int count);
    repeat (count * Depth) @(cycle_done);
  endtask

  // Runs until the given crossing cycle is the next one
  task automatic run_to_cycle(int target);
    while (cyc != target) @(cycle_done);
  endtask

  // Flips bit `bit_index` of the ring word that lane n uses in MAC cycle m of
  // the slot after the current cycle, in the DUT and in the model.
  // Called after do_cycle, so cyc and tabs already describe the next cycle.
  task automatic flip_ring(int n, int m, int bit_index);
    int delta;
    int entry;
    delta = (m - ((cyc >= 7) ? cyc - 7 : cyc + 4) + Depth) % Depth;
    if (delta == Depth - 1) fail("flip_ring called in the cycle of its target");
    entry = int'((tabs + delta) % Depth);
    flip_group = n / LanesPerWord;
    flip_lane = n % LanesPerWord;
    flip_pos = delta + 1;
    flip_bit = bit_index;
    ->flip_ev;
    #0.01;
    flip_group = -1;
    mring[n][entry][bit_index] = ~mring[n][entry][bit_index];
  endtask

  // Returns after the cycle whose MAC cycle is m_before has been driven
  task automatic wait_mac(int m_before);
    while (((cyc >= 7) ? cyc - 7 : cyc + 4) != m_before) @(cycle_done);
    @(cycle_done);
  endtask

  function automatic string ff_name(int t);
    ff_target_e target;
    target = ff_target_e'(t);
    return target.name();
  endfunction

  // Flips one bit of a MAC flop in MAC cycle m and checks that at most one
  // frame differs from the model in the next four crossings, by which time
  // every frame that was in the array at the flip has been checked. A copy of
  // a triplicated register must spoil no frame and raise one TMR event. The
  // copy and bit are given for the triplicated targets, and lane, bit and
  // the other indices of single flops are drawn here.
  task automatic flip_trial(ff_target_e target, int copy, int bit_index, int m);
    bit tmr;
    int limit;
    int count;
    string list;
    tmr   = int'(target) < FfFirstSingle;
    limit = tmr ? 0 : 1;
    wait_mac(m);
    ff_copy  = copy;
    ff_index = 0;
    ff_bit   = bit_index;
    case (target)
      FfLaneConv: ff_index = $urandom_range(Groups - 1);
      FfWindowPos: begin
        ff_index = $urandom_range(Tiles - 1);
        ff_bit   = $urandom_range(PosW - 1);
      end
      // A step past the last dense cycle would stop the run on a range assertion
      FfDenseStep:
      do
        ff_bit = $urandom_range(StepW - 1);
      while ((int'(u_dut.dense_step_q) ^ (1 << ff_bit)) >= Depth - ConvCycles);
      FfActPos: ff_bit = $urandom_range(PosW - 1);
      FfConvCtx, FfDenseCtx: ff_bit = $urandom_range($bits(sl_ctx_t) - 1);
      FfAccOut: ff_bit = $urandom_range($bits(acc_t) - 1);
      FfActQ: begin
        ff_index = $urandom_range(Lanes - 1);
        ff_bit   = $urandom_range(ActW - 1);
      end
      FfWeightQ: begin
        ff_index = $urandom_range(Lanes - 1);
        ff_bit   = $urandom_range(WeightW - 1);
      end
      FfProdQ: begin
        ff_index = $urandom_range(Lanes - 1);
        ff_bit   = $urandom_range(ProdW - 1);
      end
      // Sums and biased sums take bits at or above the shift of 6 of the
      // trials, since a lower bit is mostly rounded away
      FfConvSum: begin
        ff_index = $urandom_range(Pairs - 1);
        ff_bit   = $urandom_range(ConvAccW - 1, 6);
      end
      FfDenseSum: begin
        ff_index = $urandom_range(Latents - 1);
        ff_bit   = $urandom_range(DenseSumW - 1);
      end
      FfAcc: begin
        ff_index = $urandom_range(Latents - 1);
        ff_bit   = $urandom_range(DenseAccW - 1);
      end
      FfBiased: begin
        ff_index = $urandom_range(Pairs - 1);
        ff_bit   = $urandom_range(ConvAccW, 6);
      end
      FfScaled: begin
        ff_index = $urandom_range(Pairs - 1);
        ff_bit   = $urandom_range(ConvAccW);
      end
      FfActMem: begin
        ff_copy  = $urandom_range(1);
        ff_index = $urandom_range(Acts - 1);
        ff_bit   = $urandom_range(ActW - 1);
      end
      default: ;
    endcase
    trial_frames.delete();
    trial_on  = 1'b1;
    ff_done   = 1'b0;
    ff_target = target;
    ->ff_ev;
    #0.01;
    ff_target = FfNone;
    if (!ff_done || ff_after !== ~ff_before) begin
      fail($sformatf(
           "flip of %s copy %0d index %0d bit %0d did not take",
           target.name(),
           ff_copy,
           ff_index,
           ff_bit
           ));
    end
    // The lone copy is seen in this cycle and reported in the next
    if (tmr) exp_evt = 1'b1;
    run_crossings(4);
    trial_on = 1'b0;
    count = trial_frames.num();
    ff_trials[target]++;
    if (count == 1) ff_one[target]++;
    if (count > 1) ff_many[target]++;
    if (count > ff_most[target]) ff_most[target] = count;
    if (count > limit) begin
      list = "";
      foreach (trial_frames[x]) list = {list, $sformatf(" %0d", x)};
      fail($sformatf(
           "flip of %s copy %0d index %0d bit %0d in MAC cycle %0d spoiled %0d frames (%s ), at most %0d allowed",
           target.name(),
           ff_copy,
           ff_index,
           ff_bit,
           m,
           count,
           list,
           limit
           ));
    end
  endtask

  function automatic conv_cfg_t random_cfg(int shift, int bias_span);
    conv_cfg_t result;
    result.shift = shift;
    for (int p = 0; p < Pairs; p++) begin
      int v;
      v = $urandom_range(2 * bias_span) - bias_span;
      if (v > 32767) v = 32767;
      if (v < -32768) v = -32768;
      result.bias[p] = v;
    end
    return result;
  endfunction

  function automatic void drive_fcfg(conv_cfg_t value);
    logic [$bits(fcfg_t)-1:0] raw;
    for (int b = 0; b < $bits(fcfg_t); b++) raw[b] = 1'($urandom());
    fcfg = raw;
    fcfg.conv_shift = ShiftW'(value.shift);
    for (int p = 0; p < Pairs; p++) fcfg.conv_bias[p] = BiasW'(value.bias[p]);
  endfunction

  // Switches the convolution configuration at x_0, the next crossing. The
  // shadow value is set two crossings ahead and replaced by junk two
  // crossings after, so a load at the wrong time is caught.
  task automatic config_switch(conv_cfg_t value, bit drop_copy);
    drive_fcfg(value);
    run_crossings(2);
    run_to_cycle(0);
    @(cycle_done);
    cfg_prev = cfg_cur;
    cfg_cur = value;
    switch_x0 = xing;
    cfg_switch = 3'b111;
    if (drop_copy) cfg_switch[$urandom_range(2)] = 1'b0;
    @(cycle_done);
    cfg_switch = '0;
    // A missing copy shows as one register mismatch, reported in cycle 2
    exp_evt = drop_copy;
    run_crossings(2);
    drive_fcfg(random_cfg($urandom_range(15), 32768));
  endtask

  task automatic apply_reset(int hold_cycles, int idle_cycles);
    rst_n = '0;
    in_reset = 1'b1;
    running = 1'b0;
    cyc = 0;
    exp_acc_valid = 1'b0;
    for (int m = 0; m < Depth; m++) rep_pend[m] = 1'b0;
    for (int p = 0; p < Pairs; p++) begin
      cfg_prev.bias[p] = 0;
      cfg_cur.bias[p]  = 0;
    end
    cfg_prev.shift = 0;
    cfg_cur.shift  = 0;
    repeat (hold_cycles) @(cycle_done);
    rst_n = 3'b011;
    @(cycle_done);
    rst_n = 3'b111;
    in_reset = 1'b0;
    repeat (idle_cycles) @(cycle_done);
    xing = xing + 20;
    x_start = xing;
    switch_x0 = xing;
    running = 1'b1;
  endtask

  // STIMULUS
  initial begin
    conv_cfg_t cfg_value;
    int padded;
    int single_spoiling;

    cfg_switch = '0;
    wbus = '0;
    features = '0;
    tick = '0;
    slot = '0;
    for (int p = 0; p < Pairs; p++) begin
      cfg_prev.bias[p] = 0;
      cfg_cur.bias[p]  = 0;
    end
    cfg_prev.shift = 0;
    cfg_cur.shift  = 0;
    drive_fcfg(cfg_cur);
    for (int s = 0; s < Hist; s++) begin
      for (int m = 0; m < Depth; m++) used_known[s][m] = 1'b0;
    end

    // Power-up with random flop contents and an unknown ring set
    make_weights(0);
    start_load();
    slot_fixed = SlotUnloaded;
    apply_reset(5, 30);
    run_crossings(26);

    // Random traffic, random slot states and single upset copies
    slot_fixed = -1;
    corrupt_copies = 1'b1;
    config_switch(random_cfg(4, 4000), 1'b0);
    run_crossings(12);

    // A flip in one copy of the active configuration
    run_to_cycle(2);
    @(cycle_done);
    cfg_flip_bit = $urandom_range(Pairs * BiasW + ShiftW - 1);
    ->flip_ev;
    #0.01;
    cfg_flip_bit = -1;
    exp_evt = 1'b1;
    run_crossings(6);

    // Constant features
    feat_mode = FeatZero;
    run_crossings(6);
    feat_mode = FeatFull;
    run_crossings(6);
    feat_mode = FeatRandom;

    // Every shift with signed biases, every other switch with one copy missing
    for (int shift = 0; shift < 16; shift++) begin
      cfg_value = random_cfg(shift, (shift < 7) ? 1 << (shift + 10) : 32768);
      config_switch(cfg_value, shift % 2 == 1);
    end
    run_crossings(4);

    // Single ring flips, one per slot, in random lanes, cycles and bits
    for (int trial = 0; trial < 12; trial++) begin
      int m;
      m = $urandom_range(Depth - 1);
      wait_mac((m + Depth - 3) % Depth);
      flip_ring($urandom_range(Lanes - 1), m, $urandom_range(6));
      run_crossings(3);
    end

    // Two flips in one MAC cycle in different groups
    for (int trial = 0; trial < 4; trial++) begin
      int m;
      int first;
      int second;
      m = $urandom_range(Depth - 1);
      first = $urandom_range(Lanes - 1);
      do second = $urandom_range(Lanes - 1); while (second / LanesPerWord == first / LanesPerWord);
      wait_mac((m + Depth - 3) % Depth);
      flip_ring(first, m, $urandom_range(6));
      flip_ring(second, m, $urandom_range(6));
      run_crossings(4);
    end

    // Flips of every copy of the activation buffer's bank select in every
    // cycle of a slot, twice, then of every copy and bit of the MAC cycle and
    // the convolution slot state, each flip in a slot of its own. A moderate
    // shift keeps most activations off zero and off the clamp, so that a
    // flip in a convolution register shows in the frame.
    config_switch(random_cfg(6, 3000), 1'b0);
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < 3; k++) begin
        for (int m = 0; m < Depth; m++) flip_trial(FfBank, k, 0, m);
      end
    end
    for (int k = 0; k < 3; k++) begin
      for (int b = 0; b < 2; b++) begin
        for (int m = 0; m < Depth; m++) flip_trial(FfConvSlot, k, b, m);
      end
    end
    for (int k = 0; k < 3; k++) begin
      for (int b = 0; b < CycleW; b++) begin
        for (int m = 0; m < Depth; m++) flip_trial(FfMacCycle, k, b, m);
      end
    end

    // Flips of the single strobes, context, lane, tree and requantization
    // registers and the activation buffer in every cycle of a slot, twice
    for (int t = FfFirstSingle; t < FfTargets; t++) begin
      for (int round = 0; round < 2; round++) begin
        for (int m = 0; m < Depth; m++) flip_trial(ff_target_e'(t), 0, 0, m);
      end
    end

    // Reload of extreme weights while frames run, with flips in words the
    // bus delivers in the same cycle
    make_weights(1);
    start_load();
    slot_fixed = SlotReload;
    for (int trial = 0; trial < 6; trial++) begin
      int m;
      int q;
      m = $urandom_range(Depth - 1);
      wait_mac((m + Depth - 2) % Depth);
      q = -1;
      for (int g = Groups - 1; g >= 0; g--) if (load_pend[m][g]) q = g;
      if (q >= 0 && !rep_pend[m])
        flip_ring(LanesPerWord * q + $urandom_range(3), m, $urandom_range(6));
      run_crossings(2);
    end
    while (load_busy()) @(cycle_done);
    slot_fixed = -1;
    run_crossings(8);
    feat_mode = FeatFull;
    run_crossings(4);
    feat_mode = FeatRandom;

    // Utilization with all weights at 31 and full-scale features
    make_weights(2);
    start_load();
    while (load_busy()) @(cycle_done);
    config_switch(random_cfg(0, 0), 1'b0);
    feat_mode = FeatFull;
    run_crossings(4);
    measure_util = 1'b1;
    run_crossings(2);
    measure_util = 1'b0;
    feat_mode = FeatRandom;

    // Reset in the middle of traffic, then a random set again
    make_weights(0);
    start_load();
    run_crossings(5);
    run_to_cycle(4);
    apply_reset(4, 25);
    run_crossings(10);
    while (load_busy()) @(cycle_done);
    config_switch(random_cfg(3, 3000), 1'b0);
    run_crossings(8);

    // SUMMARY
    $display("tb_sl_mac: %0d frames, %0d convolution sums, %0d flagged frames, %0d repairs checked",
             frames_checked, conv_checked, werr_frames, repairs_checked);
    $display("tb_sl_mac: merged slot states seen %0d %0d %0d %0d", slot_kinds_seen[0],
             slot_kinds_seen[1], slot_kinds_seen[2], slot_kinds_seen[3]);
    // Lanes carrying a weight feed a result. Taps on the padding multiply a
    // zero window value, so they feed the sum with a zero product.
    padded = 0;
    for (int j = 0; j < ConvCycles; j++) begin
      for (int tap = 0; tap < Taps; tap++) begin
        if (2 * (j / 2) + tap / Kernel >= Side || 2 * (j % 2) + tap % Kernel >= Side)
          padded += Pairs;
      end
    end
    $display(
        "tb_sl_mac: multiplier utilization %0d of %0d lane-cycles (%0.1f%%), %0d nonzero products, %0d padding taps",
        util_weighted, util_lane_cycles,
        100.0 * util_weighted / (util_lane_cycles == 0 ? 1 : util_lane_cycles), util_products,
        padded);
    if (util_lane_cycles != Lanes * Depth || util_weighted != Products
        || util_products != Products - padded) begin
      fail("multiplier utilization");
    end
    single_spoiling = 0;
    for (int t = 0; t < FfTargets; t++) begin
      $display(
          "tb_sl_mac: flips of %s: %0d, %0d spoiled one frame, %0d more than one, at most %0d frames spoiled",
          ff_name(t), ff_trials[t], ff_one[t], ff_many[t], ff_most[t]);
      if (t >= FfFirstSingle) single_spoiling += ff_one[t];
    end
    if (ff_trials[FfBank] != 6 * Depth || ff_trials[FfConvSlot] != 6 * Depth
        || ff_trials[FfMacCycle] != 3 * CycleW * Depth) begin
      fail("flips of the triplicated strobes missing");
    end
    for (int t = FfFirstSingle; t < FfTargets; t++) begin
      if (ff_trials[t] != 2 * Depth) fail($sformatf("flips of %s missing", ff_name(t)));
    end
    // The single flops show that a flip seen by the checks is caught as a spoiled frame
    if (single_spoiling < Depth * (FfTargets - FfFirstSingle) / 2) begin
      fail("flips of single flops spoiled too few frames");
    end
    if (frames_checked < 150) fail("too few frames checked");
    if (werr_frames < 12) fail("too few frames with weight errors");
    if (repairs_checked < 12) fail("too few repairs checked");
    for (int k = 0; k < 4; k++) if (slot_kinds_seen[k] == 0) fail("a merged slot state never seen");
    if (errors == 0) $display("tb_sl_mac: PASS");
    else $display("tb_sl_mac: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("tb_sl_mac: FAIL (timeout)");
    $finish;
  end

endmodule
