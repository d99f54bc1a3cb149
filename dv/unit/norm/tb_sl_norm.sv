// Self-checking test of the unpacker and normalizer against a model of the features and energy.
`timescale 1ns / 1ps
module tb_sl_norm;
  import sl_pkg::*;

  localparam int unsigned Slot = SL_CFG.slot_cycles;
  localparam int unsigned PhaseLen = 26;  // crossings between configuration switches
  localparam int unsigned NumPhases = 48;
  localparam int unsigned NumFrames = PhaseLen * NumPhases + 4;
  localparam int unsigned NumKinds = 13;
  localparam int unsigned ResetPhase = 21;  // phase with a reset in the middle of traffic
  localparam int unsigned UpsetPhase = 30;  // switch with one pulse copy missing
  localparam int unsigned StrayPhase = 33;  // stray pulse on one copy
  localparam int unsigned MaxReports = 20;
  localparam int unsigned ScaleAtReset = 8;

  typedef logic [NumChannels-1:0][ChanW-1:0] codes_t;

  int errors = 0;
  int checks = 0;
  int boundary_checks = 0;  // frames at x_0 - 1 and x_0 whose features depend on k

  // CLOCK AND DUT
  logic clk;
  logic [2:0] rst_n;
  sl_aligned_t aligned;
  sl_tick_t [2:0] tick;
  sl_fcfg_t fcfg;
  logic [2:0] cfg_switch;
  sl_feat_t features;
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
  function automatic longint decode(input logic [ChanW-1:0] code);
    longint exponent;
    longint mantissa;
    exponent = longint'(code[7:4]);
    mantissa = longint'(code[3:0]);
    if (exponent == 0) return 8 * mantissa;
    return (16 + mantissa) * (longint'(1) << (exponent + 2));
  endfunction

  function automatic sl_feat_t model(input codes_t codes, input sl_ctx_t ctx, input int scale);
    sl_feat_t result;
    longint value[NumChannels];
    longint sum;
    longint lead;
    longint mant;
    longint recip;
    longint feature;
    sum = 0;
    for (int c = 0; c < NumChannels; c++) begin
      value[c] = decode(codes[c]);
      sum += value[c];
    end
    result.ctx = ctx;
    result.ctx.saturated = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      if (codes[c] == 8'hFF) result.ctx.saturated = 1'b1;
    end
    result.ctx.zero_sum = sum == 0;
    result.feat = '0;
    lead = 0;
    for (int i = 0; i < 63; i++) begin
      if (((sum >> i) & 1) == 1) lead = longint'(i);
    end
    if (sum < 1024) result.ctx.energy = EnergyW'(sum);
    else result.ctx.energy = {5'(lead - 9), 10'((sum >> (lead - 10)) % 1024)};
    if (sum != 0) begin
      if (lead >= 7) mant = sum >> (lead - 7);
      else mant = sum << (7 - lead);
      recip = 32768 / mant;
      for (int c = 0; c < NumChannels; c++) begin
        feature = (value[c] * recip * (longint'(1) << scale)) / (longint'(1) << (8 + lead));
        result.feat[c] = feature > 255 ? 8'd255 : 8'(feature);
      end
    end
    return result;
  endfunction

  // STIMULUS PLAN
  codes_t frame_codes[NumFrames];
  sl_ctx_t frame_ctx[NumFrames];
  int frame_scale[NumFrames];  // -1 before the first checked frame
  int frame_alt_scale[NumFrames];  // second allowed value around a reset, else -1
  int phase_scale[NumPhases];
  int reset_crossing;
  int reset_cycle;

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

  initial begin
    int scale;
    int before_reset;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));

    // Every k from 0 to 15 in the first phases, then random values.
    for (int p = 0; p < NumPhases; p++) begin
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
    for (int n = 0; n < NumFrames; n++) begin
      // Random full-range frames on both sides of every x_0, where k changes
      if (n % PhaseLen == PhaseLen - 1 || n % PhaseLen == 0) frame_codes[n] = make_codes(6);
      else frame_codes[n] = make_codes(n % NumKinds);
      for (int b = 0; b < $bits(sl_ctx_t); b++) frame_ctx[n][b] = 1'($urandom());
      if (n % PhaseLen == 0 && n / PhaseLen < NumPhases) scale = phase_scale[n/PhaseLen];
      frame_alt_scale[n] = -1;
      // A reset in crossing R returns k to 8. The frames read in R - 1 and R are in flight
      // and may use either value.
      if (n == reset_crossing - 1) before_reset = scale;
      if (n >= reset_crossing - 1 && n < (ResetPhase + 1) * PhaseLen) scale = ScaleAtReset;
      if (n >= reset_crossing - 1 && n <= reset_crossing) frame_alt_scale[n] = before_reset;
      frame_scale[n] = n < 2 ? -1 : scale;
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
    if (next_cycle == int'(CycAlignRead) + 3 && next_crossing < NumFrames) begin
      aligned.word <= frame_codes[next_crossing];
      aligned.ctx  <= frame_ctx[next_crossing];
    end

    // Shadow NORM_SCALE: the next value well before x_0, a stray value after the commit
    if (next_cycle == 4 && next_crossing % PhaseLen == PhaseLen - 6 && phase + 1 < NumPhases) begin
      fcfg.norm_scale <= 4'(phase_scale[phase+1]);
    end
    if (next_cycle == 2 && next_crossing % PhaseLen == 8 && phase < NumPhases) begin
      fcfg.norm_scale <= 4'(phase_scale[phase] + $urandom_range(15, 1));
      for (int i = 0; i < NumConv; i++) fcfg.conv_bias[i] <= 16'($urandom());
    end

    // Switch pulse in cycle 0 of x_0
    switch_mask = '0;
    if (next_cycle == 0 && next_crossing % PhaseLen == 0 && phase > 0 && phase < NumPhases) begin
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
  sl_feat_t held;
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
    sl_feat_t expected;
    sl_feat_t alternative;
    logic match;
    expected = model(frame_codes[frame], frame_ctx[frame], frame_scale[frame]);
    match = features === expected;
    if (!match && frame_alt_scale[frame] >= 0) begin
      alternative = model(frame_codes[frame], frame_ctx[frame], frame_alt_scale[frame]);
      match = features === alternative;
    end
    checks++;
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
      if (cycle == 6 && frame >= 0 && frame < NumFrames && frame_scale[frame] >= 0) begin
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
  logic [6:0] rom_index;
  logic [8:0] rom_recip;

  sl_recip_rom u_rom (
      .index_i(rom_index),
      .recip_o(rom_recip)
  );

  initial begin
    for (int i = 0; i < 128; i++) begin
      rom_index = 7'(i);
      #0.01;
      if (int'(rom_recip) != 32768 / (128 + i)) begin
        errors++;
        $display("FAIL reciprocal of m = %0d: %0d", 128 + i, rom_recip);
      end
      checks++;
    end
  end

  // END
  initial begin
    wait (crossing == NumFrames + 1);
    if (checks < NumFrames + 100) report($sformatf("only %0d checks ran", checks));
    if (boundary_checks < NumPhases)
      report($sformatf("only %0d switch boundaries", boundary_checks));
    $display("tb_sl_norm: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("tb_sl_norm: PASS");
    else $display("tb_sl_norm: FAIL");
    $finish;
  end

endmodule
