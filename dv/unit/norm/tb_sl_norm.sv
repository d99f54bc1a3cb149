// Self-checking test of the unpacker and normalizer against a model of the features and energy.
`timescale 1ns / 1ps
module tb_sl_norm;
  import sl_pkg::*;

  // PAYLOAD TYPES
  typedef sl_types#(SL_CFG)::aligned_t aligned_t;
  typedef sl_types#(SL_CFG)::fcfg_t fcfg_t;
  typedef sl_types#(SL_CFG)::feat_t feat_t;

  localparam int unsigned Slot = SL_CFG.slot_cycles;
  localparam int unsigned PhaseLen = 26;  // crossings between configuration switches
  localparam int unsigned RandomPhases = 48;  // phases of random frames before the sweep
  localparam int unsigned NumKinds = 13;
  localparam int unsigned ResetPhase = 21;  // phase with a reset in the middle of traffic
  localparam int unsigned UpsetPhase = 30;  // switch with one pulse copy missing
  localparam int unsigned StrayPhase = 33;  // stray pulse on one copy
  localparam int unsigned MaxReports = 20;
  localparam int unsigned ScaleAtReset = 8;
  localparam int unsigned TargetChannels = 40;  // sweep channels given a random feature first
  localparam longint FeatureTarget = 300;
  localparam longint MaxValue = 31 * 2 ** 17;  // decoded 0xFF
  localparam longint MaxSum = NumChannels * MaxValue;
  localparam int unsigned TopLead = SumW - 1;
  localparam real ProductBound = 0.08;  // LSB, P_c / 2^n against x_c 2^k / S
  localparam real FeatureBound = 0.58;  // LSB, f_c against x_c 2^k / S
  localparam real ClampEdge = 255.5;

  typedef logic [NumChannels-1:0][ChanW-1:0] codes_t;

  int errors = 0;
  int checks = 0;
  int boundary_checks = 0;  // frames at x_0 - 1 and x_0 whose features depend on k
  int table_checks = 0;
  longint bound_checks = 0;
  int feature_checks = 0;
  real worst_product = 0.0;  // LSB
  real worst_feature = 0.0;  // LSB
  int num_phases;
  int num_frames;

  // CLOCK AND DUT
  logic clk;
  logic [2:0] rst_n;
  aligned_t aligned;
  sl_tick_t [2:0] tick;
  fcfg_t fcfg;
  logic [2:0] cfg_switch;
  feat_t features;
  sl_evt_t evt;

  initial begin
    clk   = 1'b0;
    rst_n = '0;
    forever #1.136 clk = ~clk;
  end

  sl_unpack_norm #(
      .CFG(SL_CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .aligned_i   (aligned),
      .tick_i      (tick),
      .fcfg_i      (fcfg),
      .cfg_switch_i(cfg_switch),
      .features_o  (features),
      .evt_o       (evt)
  );

  // MODEL
  // The features follow the specification's integer formula. The checks
  // against the exact quotient run in double precision.
  function automatic longint decode(input logic [ChanW-1:0] code);
    longint exponent;
    longint mantissa;
    exponent = longint'(code[7:4]);
    mantissa = longint'(code[3:0]);
    if (exponent == 0) return 8 * mantissa;
    return (16 + mantissa) * (longint'(1) << (exponent + 2));
  endfunction

  function automatic longint code_mantissa(input logic [ChanW-1:0] code);
    if (code[7:4] == 0) return longint'(code[3:0]);
    return 16 + longint'(code[3:0]);
  endfunction

  function automatic longint code_exponent(input logic [ChanW-1:0] code);
    if (code[7:4] == 0) return 3;
    return longint'(code[7:4]) + 2;
  endfunction

  function automatic longint leading_one(input longint value);
    longint lead;
    lead = 0;
    for (int i = 0; i < 63; i++) begin
      if (((value >> i) & 1) == 1) lead = longint'(i);
    end
    return lead;
  endfunction

  function automatic longint mantissa_of(input longint sum);
    longint lead;
    lead = leading_one(sum);
    if (lead >= 11) return sum >> (lead - 11);
    return sum << (11 - lead);
  endfunction

  function automatic longint reciprocal(input longint mantissa);
    return longint'($floor(2.0 ** 26 / real'(2 * mantissa + 1) + 0.5));
  endfunction

  function automatic longint shift_of(input logic [ChanW-1:0] code, input longint sum,
                                      input int scale);
    return leading_one(sum) + 14 - code_exponent(code) - longint'(scale);
  endfunction

  function automatic longint feature_of(input logic [ChanW-1:0] code, input longint sum,
                                        input int scale);
    longint product;
    longint shift;
    longint feature;
    product = code_mantissa(code) * reciprocal(mantissa_of(sum));
    shift   = shift_of(code, sum, scale);
    if (shift >= 1) feature = (product + (longint'(1) << (shift - 1))) >> shift;
    else feature = product << -shift;
    return feature > 255 ? 255 : feature;
  endfunction

  // P_c / 2^n and the exact x_c 2^k / S
  function automatic real scaled_product(input logic [ChanW-1:0] code, input longint sum,
                                         input int scale);
    return real'(code_mantissa(code) * reciprocal(mantissa_of(sum))) *
        2.0 ** real'(-shift_of(code, sum, scale));
  endfunction

  function automatic real exact_feature(input logic [ChanW-1:0] code, input longint sum,
                                        input int scale);
    return real'(decode(code)) * 2.0 ** real'(scale) / real'(sum);
  endfunction

  function automatic feat_t model(input codes_t codes, input sl_ctx_t ctx, input int scale);
    feat_t  result;
    longint sum;
    longint lead;
    sum = 0;
    for (int c = 0; c < NumChannels; c++) sum += decode(codes[c]);
    result.ctx = ctx;
    result.ctx.saturated = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (codes[c] == 8'hFF) result.ctx.saturated = 1'b1;
    end
    result.ctx.zero_sum = sum == 0;
    result.feat = '0;
    lead = leading_one(sum);
    if (sum < 1024) result.ctx.energy = EnergyW'(sum);
    else result.ctx.energy = {5'(lead - 9), 10'((sum >> (lead - 10)) % 1024)};
    if (sum != 0) begin
      for (int c = 0; c < NumChannels; c++) result.feat[c] = 8'(feature_of(codes[c], sum, scale));
    end
    return result;
  endfunction

  // Precision of the features of one frame against the exact quotient
  task automatic check_precision(input codes_t codes, input int scale, input feat_t seen);
    longint sum;
    real exact;
    real error;
    sum = 0;
    for (int c = 0; c < NumChannels; c++) sum += decode(codes[c]);
    if (sum == 0) return;
    for (int c = 0; c < NumChannels; c++) begin
      exact = exact_feature(codes[c], sum, scale);
      feature_checks++;
      if (exact > ClampEdge) begin
        if (seen.feat[c] != 8'd255) begin
          report($sformatf("f[%0d] = %0d, exact %f is past full scale", c, seen.feat[c], exact));
        end
        continue;
      end
      error = real'(seen.feat[c]) - exact;
      if (error < 0.0) error = -error;
      if (error > worst_feature) worst_feature = error;
      if (error > FeatureBound) begin
        report($sformatf(
               "f[%0d] = %0d, exact %f (code %h, k %0d)", c, seen.feat[c], exact, codes[c], scale));
      end
    end
  endtask

  // STIMULUS PLAN
  codes_t frame_codes[];
  sl_ctx_t frame_ctx[];
  int frame_scale[];  // -1 before the first checked frame
  int frame_alt_scale[];  // second allowed value around a reset, else -1
  int phase_scale[];
  int reset_crossing;
  int reset_cycle;
  longint sweep_sum[$];  // both ends of every mantissa interval, for e = 3 to 27
  int sweep_skipped = 0;
  bit sweep_seen[2048];  // m - 2048 of every sweep frame built

  function automatic codes_t make_codes(input int kind);
    codes_t codes;
    int channel;
    codes   = '0;
    channel = $urandom_range(NumChannels - 1);
    case (kind)
      0: ;  // all zero
      1: codes[channel] = 8'hFF;
      2: codes = '1;
      3: codes[channel] = 8'h01;  // smallest value, e = 3
      4: codes[channel] = 8'($urandom_range(8'h1F, 8'h01));
      5: begin
        codes[channel] = 8'h01;
        codes[(channel+17)%NumChannels] = 8'h0F;
      end
      6: for (int c = 0; c < NumChannels; c++) codes[c] = 8'($urandom());
      7:
      for (int c = 0; c < NumChannels; c++) if ($urandom_range(7) == 0) codes[c] = 8'($urandom());
      8: begin
        // Random magnitude, so that every leading-one position is reached
        int top;
        top = $urandom_range(15);
        for (int c = 0; c < NumChannels; c++) begin
          if ($urandom_range(3) != 0) codes[c] = {4'($urandom_range(top)), 4'($urandom())};
        end
      end
      9: begin
        for (int c = 0; c < NumChannels; c++) codes[c] = 8'($urandom_range(8'h2F));
        codes[channel] = 8'hFF;
      end
      10: for (int c = 0; c < NumChannels; c++) codes[c] = 8'(c * 5 + 1);
      11: begin
        for (int c = 0; c < NumChannels; c++) codes[c] = 8'($urandom());
        for (int l = 0; l < NumLinks; l++) begin
          if ($urandom_range(2) == 0) codes[l*4+:4] = '0;
        end
      end
      default: begin
        int corner;
        corner = $urandom_range(3);
        codes[corner==0?0 : corner==1?15 : corner==2?16 : 47] = 8'($urandom_range(8'h0F, 8'h01));
      end
    endcase
    return codes;
  endfunction

  // Largest code whose value does not exceed the argument
  function automatic logic [ChanW-1:0] code_at_most(input longint value);
    longint exponent;
    if (value >= MaxValue) return 8'hFF;
    if (value < 128) return 8'(value / 8);
    exponent = leading_one(value) - 6;
    return {4'(exponent), 4'((value >> (exponent + 2)) - 16)};
  endfunction

  // Channels that add up to the given sum. Forty channels get a random feature
  // up to 300, then each channel in turn is raised to the largest code that
  // the remainder allows. Returns 0 if the sum cannot be built this way.
  function automatic bit build_sweep(input longint sum, input int scale, output codes_t codes);
    int order[NumChannels];
    longint value[NumChannels];
    longint remaining;
    longint limit;
    longint wanted;
    longint raised;
    int pick;
    int swap;

    for (int c = 0; c < NumChannels; c++) order[c] = c;
    for (int i = NumChannels - 1; i > 0; i--) begin
      pick = $urandom_range(i);
      swap = order[i];
      order[i] = order[pick];
      order[pick] = swap;
    end

    remaining = sum;
    for (int c = 0; c < NumChannels; c++) value[c] = 0;
    for (int i = 0; i < TargetChannels; i++) begin
      limit = (remaining << scale) / sum;
      if (limit > FeatureTarget) limit = FeatureTarget;
      wanted = (longint'($urandom_range(int'(limit))) * sum) >> scale;
      if (wanted > remaining) wanted = remaining;
      value[order[i]] = decode(code_at_most(wanted));
      remaining -= value[order[i]];
    end

    for (int pass = 0; pass < 3; pass++) begin
      for (int i = 0; i < NumChannels; i++) begin
        raised = decode(code_at_most(value[order[i]] + remaining));
        remaining -= raised - value[order[i]];
        value[order[i]] = raised;
      end
    end

    for (int c = 0; c < NumChannels; c++) codes[c] = code_at_most(value[c]);
    return remaining == 0;
  endfunction

  initial begin
    int scale;
    int before_reset;
    int seed;
    int sweep_phases;
    longint low;
    longint high;
    longint target;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));

    // Sweep sums, multiples of 8 as every decoded value is
    for (int lead = 3; lead <= TopLead; lead++) begin
      for (longint m = 2048; m < 4096; m++) begin
        low  = (((m << lead) + 2047) / 2048 + 7) / 8 * 8;
        high = (((m + 1) << lead) + 2047) / 2048 - 1;
        if (high > MaxSum) high = MaxSum;
        high = high / 8 * 8;
        if (low > high) continue;
        if (mantissa_of(low) != m || leading_one(low) != longint'(lead) || mantissa_of(high) != m)
          report($sformatf("sweep sum %0d is not in the interval of m = %0d", low, m));
        sweep_sum.push_back(low);
        if (high != low) sweep_sum.push_back(high);
      end
    end
    sweep_phases = (sweep_sum.size() + PhaseLen - 1) / PhaseLen;
    num_phases = RandomPhases + sweep_phases;
    num_frames = PhaseLen * num_phases + 4;
    frame_codes = new[num_frames];
    frame_ctx = new[num_frames];
    frame_scale = new[num_frames];
    frame_alt_scale = new[num_frames];
    phase_scale = new[num_phases];

    // Every k from 0 to 15 in the first phases, then random values
    for (int p = 0; p < num_phases; p++) begin
      if (p == 0) phase_scale[p] = ScaleAtReset;
      else if (p <= 16) phase_scale[p] = p - 1;
      else phase_scale[p] = $urandom_range(15);
    end
    phase_scale[ResetPhase] = 3;
    phase_scale[ResetPhase+1] = 12;
    phase_scale[UpsetPhase-1] = 5;
    phase_scale[UpsetPhase] = 9;

    reset_crossing = ResetPhase * PhaseLen + 10;
    reset_cycle = 7;

    scale = ScaleAtReset;
    for (int n = 0; n < num_frames; n++) begin
      for (int b = 0; b < $bits(sl_ctx_t); b++) frame_ctx[n][b] = 1'($urandom());
      if (n % PhaseLen == 0 && n / PhaseLen < num_phases) scale = phase_scale[n/PhaseLen];
      frame_alt_scale[n] = -1;
      // A reset in crossing R returns k to 8. The frames read in R - 1 and R are in flight
      // and may use either value.
      if (n == reset_crossing - 1) before_reset = scale;
      if (n >= reset_crossing - 1 && n < (ResetPhase + 1) * PhaseLen) scale = ScaleAtReset;
      if (n >= reset_crossing - 1 && n <= reset_crossing) frame_alt_scale[n] = before_reset;
      frame_scale[n] = n < 2 ? -1 : scale;

      // Random full-range frames on both sides of every x_0, where k changes, then the sweep
      if (n >= RandomPhases * PhaseLen && n - RandomPhases * PhaseLen < sweep_sum.size()) begin
        target = sweep_sum[n-RandomPhases*PhaseLen];
        if (build_sweep(target, scale, frame_codes[n])) begin
          sweep_seen[11'(mantissa_of(target)-2048)] = 1'b1;
        end else begin
          // Only sums close to 48 full-scale channels are this sparse.
          sweep_skipped++;
          if (target < 44 * MaxValue) report($sformatf("sweep sum %0d not built", target));
          frame_codes[n] = make_codes(6);
        end
      end else if (n % PhaseLen == PhaseLen - 1 || n % PhaseLen == 0) begin
        frame_codes[n] = make_codes(6);
      end else begin
        frame_codes[n] = make_codes(n % NumKinds);
      end
    end
  end

  // TIMEBASE AND DRIVERS
  // Inputs change on the rising edge, as they would from the flops of the other units.
  int crossing;
  int cycle;

  initial begin
    crossing = 0;
    cycle = 0;
    aligned = '0;
    fcfg = '0;
    fcfg.norm_scale = 4'(ScaleAtReset);
    cfg_switch = '0;
    for (int k = 0; k < 3; k++) begin
      tick[k].cyc = '0;
      tick[k].seq = '0;
      tick[k].run = 1'b1;
    end
  end

  always @(posedge clk) begin
    int next_cycle;
    int next_crossing;
    int phase;
    logic [2:0] switch_mask;
    next_cycle = cycle == Slot - 1 ? 0 : cycle + 1;
    next_crossing = cycle == Slot - 1 ? crossing + 1 : crossing;
    cycle <= next_cycle;
    crossing <= next_crossing;
    phase = next_crossing / PhaseLen;

    // Tick copies, with a rare upset on one copy
    for (int k = 0; k < 3; k++) begin
      tick[k].cyc <= 4'(next_cycle);
      tick[k].seq <= 8'(next_crossing);
      tick[k].run <= 1'b1;
    end
    if ($urandom_range(40) == 0) begin
      tick[$urandom_range(2)].cyc <= 4'($urandom_range(15));
    end

    // Aligned frame from cycle 3
    if (next_cycle == int'(CycAlignRead) + 3 && next_crossing < num_frames) begin
      aligned.word <= frame_codes[next_crossing];
      aligned.ctx  <= frame_ctx[next_crossing];
    end

    // Shadow NORM_SCALE: the next value well before x_0, a stray value after the commit
    if (next_cycle == 4 && next_crossing % PhaseLen == PhaseLen - 6 && phase + 1 < num_phases) begin
      fcfg.norm_scale <= 4'(phase_scale[phase+1]);
    end
    if (next_cycle == 2 && next_crossing % PhaseLen == 8 && phase < num_phases) begin
      fcfg.norm_scale <= 4'(phase_scale[phase] + $urandom_range(15, 1));
      for (int i = 0; i < NumConv; i++) fcfg.conv_bias[i] <= 16'($urandom());
    end

    // Switch pulse in cycle 0 of x_0
    switch_mask = '0;
    if (next_cycle == 0 && next_crossing % PhaseLen == 0 && phase > 0 && phase < num_phases) begin
      switch_mask = phase == UpsetPhase ? 3'b101 : 3'b111;
    end
    if (next_cycle == 6 && next_crossing == StrayPhase * PhaseLen + 12) begin
      switch_mask = 3'b010;
    end
    cfg_switch <= switch_mask;

    // Reset in the middle of traffic, copies released one cycle apart
    if (next_crossing == 0 && next_cycle == 5) rst_n <= 3'b001;
    if (next_crossing == 0 && next_cycle == 6) rst_n <= 3'b111;
    if (next_crossing == reset_crossing && next_cycle == reset_cycle) rst_n <= 3'b000;
    if (next_crossing == reset_crossing + 1 && next_cycle == 8) rst_n <= 3'b100;
    if (next_crossing == reset_crossing + 1 && next_cycle == 9) rst_n <= 3'b111;
  end

  // CHECKS
  feat_t held;
  logic held_valid;
  logic [2:0] switch_seen;
  logic [ShiftW-1:0] shadow_seen;
  int scale_seen;
  int scale_before_edge;

  initial begin
    held_valid = 1'b0;
    switch_seen = '0;
    shadow_seen = '0;
    scale_seen = ScaleAtReset;
    scale_before_edge = ScaleAtReset;
  end

  task automatic report(input string what);
    errors++;
    if (errors <= MaxReports) $display("FAIL crossing %0d cycle %0d: %s", crossing, cycle, what);
  endtask

  task automatic compare(input int frame);
    feat_t expected;
    feat_t alternative;
    logic match;
    int scale;
    scale = frame_scale[frame];
    expected = model(frame_codes[frame], frame_ctx[frame], scale);
    match = features === expected;
    if (!match && frame_alt_scale[frame] >= 0) begin
      alternative = model(frame_codes[frame], frame_ctx[frame], frame_alt_scale[frame]);
      match = features === alternative;
      if (match) scale = frame_alt_scale[frame];
    end
    checks++;
    check_precision(frame_codes[frame], scale, features);
    if (frame % PhaseLen == PhaseLen - 1 || frame % PhaseLen == 0) begin
      alternative = model(frame_codes[frame], frame_ctx[frame], (frame_scale[frame] + 1) % 16);
      if (match && alternative !== expected) boundary_checks++;
    end
    if (!match) begin
      report($sformatf("frame %0d k %0d", frame, frame_scale[frame]));
      if (errors <= MaxReports) begin
        if (features.ctx !== expected.ctx)
          $display("  ctx %h expected %h", features.ctx, expected.ctx);
        for (int c = 0; c < NumChannels; c++) begin
          if (features.feat[c] !== expected.feat[c]) begin
            $display("  f[%0d] = %0d expected %0d (code %h)", c, features.feat[c],
                     expected.feat[c], frame_codes[frame][c]);
          end
        end
      end
    end
  endtask

  initial begin
    int   frame;
    logic mismatch_expected;
    forever begin
      @(negedge clk);

      // Features of the frame read in crossing r appear in cycle 6 of r + 1 and hold 11 cycles.
      frame = cycle >= 6 ? crossing - 1 : crossing - 2;
      if (cycle == 6 && frame >= 0 && frame < num_frames && frame_scale[frame] >= 0) begin
        compare(frame);
        held = features;
        held_valid = 1'b1;
      end else if (held_valid && features !== held) begin
        report("features_o changed while held");
      end

      // Only the normalizer mismatch bit, and only after a disagreeing switch pulse
      mismatch_expected = rst_n == 3'b111 && switch_seen != '0 && switch_seen != 3'b111 &&
        int'(shadow_seen) != scale_before_edge;
      if ((evt & ~(NumEvents'(1) << EvTmrNorm)) != '0) report("event outside EvTmrNorm");
      if (crossing > 0 && evt[EvTmrNorm] !== mismatch_expected) begin
        report($sformatf("EvTmrNorm %b expected %b", evt[EvTmrNorm], mismatch_expected));
      end
    end
  end

  // Pulses and shadow as the unit saw them on the last edge
  always @(posedge clk) begin
    switch_seen <= cfg_switch;
    shadow_seen <= fcfg.norm_scale;
    scale_before_edge <= scale_seen;
    if (rst_n != 3'b111) scale_seen <= ScaleAtReset;
    else if (cfg_switch == 3'b111 || cfg_switch == 3'b101) scale_seen <= int'(fcfg.norm_scale);
  end

  // RECIPROCAL TABLE
  logic [10:0] rom_index;
  logic [13:0] rom_recip;

  sl_recip_rom u_rom (
      .index_i(rom_index),
      .recip_o(rom_recip)
  );

  initial begin
    for (int m = 2048; m < 4096; m++) begin
      rom_index = 11'(m - 2048);
      #0.01;
      if (longint'(rom_recip) != reciprocal(longint'(m))) begin
        report($sformatf(
               "reciprocal of m = %0d is %0d, expected %0d", m, rom_recip, reciprocal(longint'(m))
               ));
      end
      table_checks++;
    end
  end

  // BOUND OF THE PRODUCT
  // Every code and k on both ends of every mantissa interval, wherever the
  // exact feature is at most 255.5
  task automatic check_bound();
    longint lead;
    longint recip;
    longint value;
    longint product;
    longint shift;
    real exact;
    real scaled;
    real error;
    foreach (sweep_sum[i]) begin
      lead  = leading_one(sweep_sum[i]);
      recip = reciprocal(mantissa_of(sweep_sum[i]));
      for (int code = 1; code < 256; code++) begin
        value = decode(8'(code));
        if (value > sweep_sum[i]) continue;
        product = code_mantissa(8'(code)) * recip;
        for (int scale = 0; scale < 16; scale++) begin
          exact = real'(value << scale) / real'(sweep_sum[i]);
          if (exact > ClampEdge) break;
          shift = lead + 14 - code_exponent(8'(code)) - longint'(scale);
          if (shift >= 0) scaled = real'(product) / real'(longint'(1) << shift);
          else scaled = real'(product << -shift);
          error = scaled > exact ? scaled - exact : exact - scaled;
          if (error > worst_product) worst_product = error;
          if (error > ProductBound) begin
            report($sformatf(
                   "P/2^n %f against %f for S %0d, code %h, k %0d",
                   scaled,
                   exact,
                   sweep_sum[i],
                   code,
                   scale
                   ));
          end
          bound_checks++;
        end
      end
    end
  endtask

  initial begin
    wait (num_frames > 0);
    check_bound();
  end

  // END
  initial begin
    wait (num_frames > 0);
    wait (crossing == num_frames + 1);
    if (checks < num_frames - 2) report($sformatf("only %0d frame checks ran", checks));
    if (table_checks != 2048) report($sformatf("only %0d table entries checked", table_checks));
    if (bound_checks == 0) report("no bound checks ran");
    if (boundary_checks < num_phases)
      report($sformatf("only %0d switch boundaries", boundary_checks));
    for (int m = 0; m < 2048; m++) begin
      if (!sweep_seen[m]) report($sformatf("no sweep frame with m = %0d", 2048 + m));
    end
    $display("tb_sl_norm: %0d sweep sums, %0d left out near the top of the range",
             sweep_sum.size(), sweep_skipped);
    $display("tb_sl_norm: worst |P/2^n - x 2^k / S| %.4f LSB over %0d code, k and sum cases",
             worst_product, bound_checks);
    $display("tb_sl_norm: worst |f - x 2^k / S| %.4f LSB below the clamp, %0d features",
             worst_feature, feature_checks);
    $display("tb_sl_norm: %0d frame checks, %0d errors", checks, errors);
    if (errors == 0) $display("tb_sl_norm: PASS");
    else $display("tb_sl_norm: FAIL");
    $finish;
  end

endmodule
