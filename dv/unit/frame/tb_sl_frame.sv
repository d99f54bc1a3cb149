// Self-checking test of the frame builder against a bit-exact frame model.
`timescale 1ns / 1ps
module tb_sl_frame;
  import sl_pkg::*;

  // PAYLOAD TYPES
  typedef sl_types#(SL_CFG)::acc_t acc_t;
  typedef sl_types#(SL_CFG)::fcfg_t fcfg_t;

  // FRAME CONSTANTS
  localparam int SlotCycles = 11;
  localparam int WarmUp = 32;
  localparam int Codes = 16;
  localparam int StEmptyBit = 0;
  localparam int StNotLoadedBit = 1;
  localparam int StReloadBit = 2;
  localparam int StSyncBit = 3;
  localparam int StStampBit = 4;
  localparam int StLaneDownBit = 5;
  localparam int StLaneErrBit = 6;
  localparam int StZeroSumBit = 7;
  localparam int StSaturatedBit = 8;
  localparam int StWeightErrBit = 9;
  localparam int StOrbitErrBit = 10;
  localparam int StSetIdBit = 11;

  // Reference values computed outside this testbench (bit-serial and
  // table-driven CRC in a script): the CRC-8/GSM-A check value, the warm-up
  // frame and a fixed data frame.
  localparam logic [7:0] CrcCheckValue = 8'h37;
  localparam logic [191:0] WarmFrame = {12'h000, 12'h011, 160'h0, 8'h87};
  localparam logic [191:0] FixedFrame = 192'habc82081448433120540bf6f3f6393bad5e731b7eb5a5add;
  localparam logic [11:0] FixedTag = 12'habc;
  localparam logic [14:0] FixedEnergy = 15'h5a5a;

  // DUT
  logic clk = 1'b0;
  logic [2:0] rst_n;
  logic rst_vote_n;

  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);
  acc_t acc;
  sl_tick_t [2:0] tick;
  sl_tcfg_t [2:0] tcfg;
  logic [2:0][SeqW-1:0] wr_seq;
  logic [2:0][SeqW-1:0] out_seq;
  sl_xrec_t out_xrec;
  logic [2:0] out_warm;
  logic [2:0] cfg_switch;
  fcfg_t fcfg;
  logic [NumOutLinks-1:0][LinkW-1:0] out_data;
  logic out_strobe;
  logic [2:0] pointuse_done;
  sl_evt_t evt;

  always #1.136 clk = ~clk;

  sl_frame_builder dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rst_vote_ni    (rst_vote_n),
      .acc_i          (acc),
      .tick_i         (tick),
      .tcfg_i         (tcfg),
      .wr_seq_i       (wr_seq),
      .out_seq_i      (out_seq),
      .out_xrec_i     (out_xrec),
      .out_warm_i     (out_warm),
      .cfg_switch_i   (cfg_switch),
      .fcfg_i         (fcfg),
      .out_data_o     (out_data),
      .out_strobe_o   (out_strobe),
      .pointuse_done_o(pointuse_done),
      .evt_o          (evt)
  );

  // MODEL
  typedef struct {
    bit written;
    bit valid;
    logic [3:0] stamp;
    logic [191:0] frame;
    int flips;
  } entry_t;

  typedef struct packed {
    logic [15:0][15:0] bias;
    logic [3:0] shift;
    logic [15:0][8:0] latent_ref;
    logic [15:0] threshold;
  } frame_cfg_t;

  int errors = 0;
  int checks = 0;

  function automatic logic [7:0] crc_serial(input logic [191:0] frame);
    logic [7:0] crc;
    logic feedback;
    crc = '0;
    for (int i = 191; i >= 8; i--) begin
      feedback = crc[7] ^ frame[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h1D;
    end
    return crc;
  endfunction

  function automatic logic [191:0] stamp_frame(input logic [11:0] tag);
    logic [191:0] frame;
    frame = '0;
    frame[191:180] = tag;
    frame[168+StEmptyBit] = 1'b1;
    frame[168+StStampBit] = 1'b1;
    frame[7:0] = crc_serial(frame);
    return frame;
  endfunction

  function automatic int code_of(input logic [20:0] acc_value, input logic [15:0] bias,
                                 input logic [3:0] shift);
    longint value;
    value = longint'($signed(acc_value)) + longint'($signed(bias));
    if (value < 0) value = 0;
    if (shift != 0) value = (value + (longint'(1) << (shift - 1))) >> shift;
    if (value > 511) value = 511;
    return int'(value);
  endfunction

  int last_l1;

  function automatic logic [191:0] model_frame(input acc_t in, input frame_cfg_t cfg);
    logic [191:0] frame;
    logic [1:0] slot;
    bit empty;
    int l1;
    int code;
    frame = '0;
    slot = in.ctx.slot;
    empty = slot == 2'd0 || slot == 2'd1 || in.ctx.sync;
    frame[191:180] = in.ctx.tag;
    frame[168+StOrbitErrBit] = in.ctx.orbit_err;
    l1 = 0;
    if (empty) begin
      frame[168+StEmptyBit] = 1'b1;
      frame[168+StNotLoadedBit] = slot == 2'd0;
      frame[168+StReloadBit] = slot == 2'd1;
      frame[168+StSyncBit] = in.ctx.sync;
    end else begin
      frame[168+StLaneDownBit] = in.ctx.lane_down;
      frame[168+StLaneErrBit] = in.ctx.lane_err;
      frame[168+StZeroSumBit] = in.ctx.zero_sum;
      frame[168+StSaturatedBit] = in.ctx.saturated;
      frame[168+StWeightErrBit] = in.ctx.weight_err;
      frame[168+StSetIdBit] = slot == 2'd3;
      for (int g = 0; g < Codes; g++) begin
        code = code_of(in.acc[g], cfg.bias[g], cfg.shift);
        frame[166-9*g-:9] = 9'(code);
        l1 += code > int'(cfg.latent_ref[g]) ? code - int'(cfg.latent_ref[g])
            : int'(cfg.latent_ref[g]) - code;
      end
      frame[167]  = l1 > int'(cfg.threshold);
      frame[22:8] = in.ctx.energy;
    end
    frame[7:0] = crc_serial(frame);
    last_l1 = l1;
    return frame;
  endfunction

  function automatic logic [11:0] bx_of(input int sender);
    return 12'((sender + 4096 * 16) * 1237 + 91);
  endfunction

  // SCENARIO
  // Crossing numbers count from the first slot of each run after reset.
  int epoch = 1;

  function automatic int latency_at(input int x);
    if (epoch == 2) return 16;
    if (x < 70) return 12;
    if (x < 100) return 15;
    return 10;
  endfunction

  function automatic int align_at(input int x);
    if (epoch == 2) return 8;
    if (x < 130) return 4;
    if (x < 160) return 3;
    return 5;
  endfunction

  function automatic int switch_at();
    if (epoch == 1) return 40;
    return 50;
  endfunction

  function automatic int second_switch_at();
    if (epoch == 1) return 230;
    return -1000;
  endfunction

  localparam int ResetCrossing = 262;
  localparam int ResetCycle = 5;
  localparam int EndCrossing = 100;

  // TIMEBASE AND MODEL STATE
  bit running = 1'b0;
  int cyc = 0;
  int x = 0;
  longint cycle_count = 0;
  int idle_cycles = 0;
  int reset_hold = 0;
  bit done = 1'b0;
  int rd_seq_of[int];

  entry_t dline[16];
  frame_cfg_t active_cfg;
  frame_cfg_t next_cfg;
  int switch_x0 = -1000;
  logic [191:0] arrival_frame;
  logic [191:0] held_frame;
  logic [191:0] next_frame;
  bit next_drop;
  bit next_stamp_err;
  bit next_ecc;
  logic [7:0] last_sent;
  longint tmr_expect_cycle = -1;
  longint tmr_ignore_until = -1;

  // Coverage of the checked outputs
  int n_data = 0;
  int n_anomaly = 0;
  int n_quiet = 0;
  int n_not_loaded = 0;
  int n_reload = 0;
  int n_sync = 0;
  int n_warm = 0;
  int n_repeat = 0;
  int n_drop = 0;
  int n_stamp_err = 0;
  int n_ecc = 0;
  int n_clamp = 0;
  int n_set1 = 0;
  int n_pointuse = 0;
  int n_tmr = 0;
  int n_fixed = 0;
  int n_boundary = 0;

  function automatic frame_cfg_t reset_cfg();
    frame_cfg_t cfg;
    cfg = '0;
    cfg.threshold = 16'hFFFF;
    return cfg;
  endfunction

  function automatic frame_cfg_t random_cfg(input int shift, input int bias_span,
                                            input int threshold);
    frame_cfg_t cfg;
    for (int g = 0; g < Codes; g++) begin
      cfg.bias[g] = 16'($signed($urandom_range(2 * bias_span)) - bias_span);
      cfg.latent_ref[g] = 9'($urandom_range(511));
    end
    cfg.shift = 4'(shift);
    cfg.threshold = 16'(threshold);
    return cfg;
  endfunction

  function automatic frame_cfg_t boundary_cfg();
    frame_cfg_t cfg;
    for (int g = 0; g < Codes; g++) begin
      cfg.bias[g] = 16'($signed($urandom_range(4000)) - 2000);
      cfg.latent_ref[g] = 9'(100 + g);
    end
    cfg.shift = 4'd0;
    cfg.threshold = 16'd300;
    return cfg;
  endfunction

  // Only the first failures are printed, later ones are counted
  function automatic void fail(input string what);
    if (errors < 40) $display("FAIL [epoch %0d crossing %0d cycle %0d] %s", epoch, x, cyc, what);
    errors++;
  endfunction

  // STIMULUS
  function automatic acc_t random_acc(input int sender);
    acc_t value;
    int span;
    int scale;
    int pick;
    pick  = $urandom_range(99);
    scale = $urandom_range(2);
    case (scale)
      0: span = 1 << 9;
      1: span = 1 << 16;
      default: span = (1 << 20) - 1;
    endcase
    for (int g = 0; g < Codes; g++) begin
      value.acc[g] = 21'($signed($urandom_range(2 * span)) - span);
    end
    value.ctx = '0;
    value.ctx.tag = bx_of(sender);
    value.ctx.orbit_err = $urandom_range(9) == 0;
    value.ctx.lane_down = $urandom_range(3) == 0;
    value.ctx.lane_err = $urandom_range(3) == 0;
    value.ctx.zero_sum = $urandom_range(5) == 0;
    value.ctx.saturated = $urandom_range(5) == 0;
    value.ctx.weight_err = $urandom_range(7) == 0;
    value.ctx.energy = 15'($urandom());
    value.ctx.sync = pick < 8;
    if (pick >= 8 && pick < 20) value.ctx.slot = 2'd0;
    else if (pick >= 20 && pick < 32) value.ctx.slot = 2'd1;
    else value.ctx.slot = 2'($urandom_range(2, 3));
    return value;
  endfunction

  // Frames with a known L1 against the boundary configuration
  function automatic acc_t crafted_acc(input int kind, input int sender, input frame_cfg_t cfg);
    acc_t value;
    int code;
    value.ctx = '0;
    value.ctx.tag = bx_of(sender);
    value.ctx.slot = 2'd2;
    value.ctx.energy = 15'($urandom());
    for (int g = 0; g < Codes; g++) begin
      if (kind == 3) code = 31 * g + 5;
      else if (g == 0) code = int'(cfg.latent_ref[0]) + int'(cfg.threshold) + kind - 1;
      else code = int'(cfg.latent_ref[g]);
      value.acc[g] = 21'(code - int'($signed(cfg.bias[g])));
    end
    if (kind == 3) begin
      value.ctx.tag = FixedTag;
      value.ctx.slot = 2'd3;
      value.ctx.lane_down = 1'b1;
      value.ctx.energy = FixedEnergy;
    end
    return value;
  endfunction

  function automatic int wr_seq_at(input int crossing);
    if (rd_seq_of.exists(crossing - 4)) return rd_seq_of[crossing-4];
    return crossing - 4 - align_at(crossing);
  endfunction

  function automatic sl_tick_t make_tick();
    sl_tick_t value;
    value.run = running;
    value.cyc = running ? 4'(cyc) : 4'($urandom_range(15));
    value.seq = running ? 8'(x) : 8'($urandom());
    return value;
  endfunction

  task automatic drive_inputs();
    sl_tick_t t;
    sl_tcfg_t c;
    int sender;
    t = make_tick();
    tick = {t, t, t};
    c.latency = 5'(latency_at(x));
    c.align = 4'(align_at(x));
    c.orbit_len = 12'd3564;
    tcfg = {c, c, c};
    wr_seq = {3{8'(wr_seq_at(x))}};
    // out_seq is valid from cycle 8 and its record from cycle 9
    sender = x + 1 - latency_at(x);
    if (running && cyc >= 8) out_seq = {3{8'(sender)}};
    else out_seq = {3{8'($urandom())}};
    if (running && cyc >= 9) out_xrec = '{bx: bx_of(sender), sync: 1'b0, orbit_err: 1'b0};
    else out_xrec = sl_xrec_t'($bits(sl_xrec_t)'($urandom()));
    out_warm   = {3{running && x + 1 <= WarmUp}};
    cfg_switch = {3{running && cyc == 0 && (x == switch_at() || x == second_switch_at())}};
  endtask

  // Upsets of single input copies. The output frames must not change, and
  // only the unit's own triplicated registers may report a mismatch.
  task automatic upset_input_copies();
    if (epoch != 1 || !running) return;
    if (x == 220 && cyc == 10) tick[2].cyc = 4'd3;
    if (x == 221 && cyc >= 9) out_seq[1] = out_seq[1] ^ 8'h25;
    if (x == 222 && cyc >= 7) wr_seq[0] = wr_seq[0] ^ 8'h81;
    if (x == 223 && cyc >= 9) out_warm[2] = 1'b1;
    if (x == 224 && cyc == 0) cfg_switch[1] = 1'b1;
    if (x == 225 && cyc == 10) tick[0].run = 1'b0;
    if (x >= 220 && x <= 225) tmr_ignore_until = cycle_count + 3;
    // Copy 2 of the point-of-use report misses the write cycle of the
    // second switch and must disagree alone.
    if (x == second_switch_at() + 4 && cyc == 8) begin
      tick[2].cyc = 4'd7;
      tmr_expect_cycle = cycle_count + 2;
    end
  endtask

  // Delay-line upsets in the entry read in this cycle
  task automatic upset_delay_line();
    int address;
    int flips;
    int first;
    int second;
    if (!running || cyc != 9) return;
    // Upsets in entries read during the warm-up or for a repeated sender
    // crossing must raise no event.
    case (epoch * 1000 + x)
      1180, 1184, 1188, 1192, 2010: flips = 1;
      1071, 1196, 1200, 1204, 2012: flips = 2;
      default: flips = 0;
    endcase
    if (flips == 0) return;
    address = (x + 1 - latency_at(x)) % 16;
    first   = $urandom_range(205);
    do second = $urandom_range(205); while (second == first);
    dut.u_dline.u_ram.mem_q[address][first] = ~dut.u_dline.u_ram.mem_q[address][first];
    if (flips == 2) begin
      dut.u_dline.u_ram.mem_q[address][second] = ~dut.u_dline.u_ram.mem_q[address][second];
    end
    dline[address].flips += flips;
  endtask

  // Upsets of one copy of the unit's own triplicated registers
  task automatic upset_own_registers();
    if (epoch != 1 || !running || cyc != 3) return;
    if (x == 210) begin
      dut.u_out.u_last_sent.g_copy[1].copy_q = dut.u_out.u_last_sent.g_copy[1].copy_q ^ 8'h10;
      tmr_expect_cycle = cycle_count + 1;
    end
    if (x == 212) begin
      dut.u_active.g_copy[0].copy_q[7] = ~dut.u_active.g_copy[0].copy_q[7];
      tmr_expect_cycle = cycle_count + 1;
    end
    if (x == 214) begin
      dut.u_switch.g_copy[2].copy_q = 3'd2;
      tmr_expect_cycle = cycle_count + 1;
    end
    if (x == 216) begin
      dut.u_pointuse.g_copy[0].copy_q = 1'b1;
      tmr_expect_cycle = cycle_count + 1;
    end
  endtask

  // Upsets of one strobe copy, which reloads at the next edge, so the port is
  // checked while the copy is still wrong: an added strobe, then a dropped one
  int n_strobe_flips = 0;

  always @(negedge clk) begin
    #0.2;
    if (epoch == 1 && running && ((x == 216 && cyc == 3) || (x == 218 && cyc == 0))) begin
      if (cyc == 3) dut.u_out.u_strobe.g_copy[1].copy_q = ~dut.u_out.u_strobe.g_copy[1].copy_q;
      else dut.u_out.u_strobe.g_copy[0].copy_q = ~dut.u_out.u_strobe.g_copy[0].copy_q;
      tmr_expect_cycle = cycle_count + 1;
      #0.2;
      if (out_strobe !== (cyc == 0)) fail($sformatf("strobe copy upset reached out_strobe %b", out_strobe));
      n_strobe_flips++;
    end
  end

  // OUTPUT MODEL
  task automatic predict_output();
    int sender;
    logic [7:0] seq;
    logic [7:0] step;
    int address;
    bit ok;
    sender = x + 1 - latency_at(x);
    seq = 8'(sender);
    next_drop = 1'b0;
    next_stamp_err = 1'b0;
    next_ecc = 1'b0;
    if (x + 1 <= WarmUp) begin
      next_frame = stamp_frame(12'h000);
      last_sent  = seq;
      n_warm++;
      return;
    end
    step = seq - last_sent;
    if (step == 0 || step >= 8'd128) begin
      next_frame = stamp_frame(bx_of(sender));
      n_repeat++;
      return;
    end
    next_drop = step != 8'd1;
    address   = int'(seq[3:0]);
    if (!dline[address].written) fail("model reads a delay-line entry never written");
    ok = dline[address].valid && dline[address].stamp == seq[7:4] && dline[address].flips < 2;
    next_ecc = dline[address].flips == 1;
    next_stamp_err = !ok;
    next_frame = ok ? dline[address].frame : stamp_frame(bx_of(sender));
    last_sent = seq;
  endtask

  task automatic count_frame(input logic [191:0] frame);
    logic [11:0] status;
    status = frame[179:168];
    if (!status[StEmptyBit]) begin
      n_data++;
      if (frame[167]) n_anomaly++;
      else n_quiet++;
      if (status[StSetIdBit]) n_set1++;
      for (int g = 0; g < Codes; g++) begin
        if (frame[166-9*g-:9] == 9'd511) n_clamp++;
      end
    end
    if (status[StNotLoadedBit]) n_not_loaded++;
    if (status[StReloadBit]) n_reload++;
    if (status[StSyncBit]) n_sync++;
    if (frame == FixedFrame) n_fixed++;
  endtask

  // CHECKS
  task automatic check_outputs();
    sl_evt_t own;
    bit strobe_expected;
    bit tmr_expected;
    logic [2:0] point_expected;
    own = '0;
    own[EvTmrFrame] = 1'b1;
    own[EvDlineEcc] = 1'b1;
    own[EvStampMismatch] = 1'b1;
    own[EvDropped] = 1'b1;
    checks++;
    if ((evt & ~own) != '0) fail($sformatf("foreign event bits %h", evt));
    tmr_expected = cycle_count == tmr_expect_cycle;
    if (cycle_count > tmr_ignore_until && evt[EvTmrFrame] !== tmr_expected) begin
      fail($sformatf("EvTmrFrame %b, expected %b", evt[EvTmrFrame], tmr_expected));
    end
    if (tmr_expected && evt[EvTmrFrame]) n_tmr++;
    point_expected = {3{running && cyc == 9 && x == switch_x0 + 4}};
    if (epoch == 1 && x == second_switch_at() + 4) point_expected[2] = 1'b0;
    if (pointuse_done !== point_expected) begin
      fail($sformatf("pointuse_done %b, expected %b", pointuse_done, point_expected));
    end
    if (pointuse_done != '0) n_pointuse++;
    strobe_expected = running && cyc == 0 && x >= 1;
    if (out_strobe !== strobe_expected) fail($sformatf("out_strobe %b", out_strobe));
    if (strobe_expected) begin
      held_frame = next_frame;
      if (evt[EvDropped] !== next_drop) fail($sformatf("EvDropped %b", evt[EvDropped]));
      if (evt[EvStampMismatch] !== next_stamp_err) begin
        fail($sformatf("EvStampMismatch %b", evt[EvStampMismatch]));
      end
      if (evt[EvDlineEcc] !== next_ecc) fail($sformatf("EvDlineEcc %b", evt[EvDlineEcc]));
      n_drop += int'(next_drop);
      n_stamp_err += int'(next_stamp_err);
      n_ecc += int'(next_ecc);
      count_frame(held_frame);
      if (x <= WarmUp && held_frame != WarmFrame) fail("model warm-up frame");
    end else if ((evt & ~(sl_evt_t'(1) << EvTmrFrame)) != '0) begin
      fail($sformatf("event outside the output cycle %h", evt));
    end
    if (out_data !== held_frame) begin
      fail($sformatf("out_data %h, expected %h", out_data, held_frame));
    end
  endtask

  // MAIN LOOP
  // Inputs are driven and outputs checked at the falling edge, so each pass
  // describes the cycle that the next rising edge closes.
  task automatic start_crossing();
    int sender;
    rd_seq_of[x] = x - align_at(x);
    sender = wr_seq_at(x);
    if (x == switch_x0 + 4) active_cfg = next_cfg;
    if (epoch == 2 && x >= 60 && x <= 62) acc = crafted_acc(x - 59, sender, active_cfg);
    else acc = random_acc(sender);
    arrival_frame = model_frame(acc, active_cfg);
    if (epoch == 2 && x >= 60 && x <= 61 && !(last_l1 == 240 + x && arrival_frame[167] == (x == 61))) begin
      fail("model boundary frame");
    end
    if (epoch == 2 && x == 62 && arrival_frame != FixedFrame) fail("model fixed frame");
    if (epoch == 2 && x >= 60 && x <= 61) n_boundary++;
    if (x == switch_at() || x == second_switch_at()) begin
      case (epoch * 10 + int'(x == second_switch_at()))
        10: next_cfg = random_cfg(6, 4000, 3800);
        11: next_cfg = random_cfg(11, 30000, 40);
        default: next_cfg = boundary_cfg();
      endcase
      fcfg = '0;
      fcfg.dense_bias = next_cfg.bias;
      fcfg.dense_shift = next_cfg.shift;
      fcfg.latent_ref = next_cfg.latent_ref;
      fcfg.threshold = next_cfg.threshold;
      fcfg.conv_shift = 4'($urandom());
      fcfg.norm_scale = 4'($urandom());
      switch_x0 = x;
    end
  endtask

  // Shadow values are free to change once the switch is complete
  task automatic scramble_shadow();
    logic [$bits(fcfg_t)-1:0] bits;
    for (int i = 0; i < $bits(fcfg_t); i++) bits[i] = 1'($urandom());
    fcfg = fcfg_t'(bits);
  endtask

  task automatic record_write();
    logic [7:0] sender;
    sender = 8'(wr_seq_at(x));
    dline[sender[3:0]] = '{
        written: 1'b1,
        valid: 1'b1,
        stamp: sender[7:4],
        frame: arrival_frame,
        flips: 0
    };
  endtask

  task automatic enter_reset();
    rst_n = '0;
    running = 1'b0;
    reset_hold = 5;
    active_cfg = reset_cfg();
    switch_x0 = -1000;
    held_frame = '0;
    tmr_expect_cycle = -1;
  endtask

  always @(negedge clk) begin
    if (!done) begin
      cycle_count++;

      // Timebase of the cycle now running
      if (running) begin
        cyc++;
        if (cyc == SlotCycles) begin
          cyc = 0;
          x++;
        end
      end else if (rst_n == 3'b111) begin
        idle_cycles++;
        if (idle_cycles == 7) begin
          running = 1'b1;
          x = 0;
          cyc = 0;
          rd_seq_of.delete();
        end
      end

      check_outputs();

      // Reset, with the three copies released one cycle apart
      if (epoch == 1 && running && x == ResetCrossing && cyc == ResetCycle) begin
        enter_reset();
        epoch = 2;
      end else if (rst_n != 3'b111) begin
        if (reset_hold > 0) reset_hold--;
        else rst_n = {rst_n[1:0], 1'b1};
        idle_cycles = 0;
      end

      if (running && cyc == 0) start_crossing();
      if (pointuse_done != '0 && running && cyc == 9) scramble_shadow();
      drive_inputs();
      upset_input_copies();
      if (running && cyc == 8) record_write();
      upset_delay_line();
      upset_own_registers();
      if (running && cyc == 10) predict_output();

      if (epoch == 2 && running && x == EndCrossing) begin
        done = 1'b1;
        report();
      end
    end
  end

  task automatic require(input int count, input int minimum, input string what);
    if (count < minimum) begin
      $display("FAIL coverage: %s seen %0d times, need %0d", what, count, minimum);
      errors++;
    end
  endtask

  task automatic report();
    require(n_data, 100, "data frames");
    require(n_anomaly, 20, "anomaly set");
    require(n_quiet, 20, "anomaly clear");
    require(n_not_loaded, 10, "NOT_LOADED frames");
    require(n_reload, 10, "RELOAD frames");
    require(n_sync, 10, "SYNC frames");
    require(n_warm, 2 * WarmUp, "warm-up frames");
    require(n_repeat, 3, "repeated sender crossings");
    require(n_drop, 1, "dropped frames");
    require(n_stamp_err, 4, "stamp mismatches");
    require(n_ecc, 4, "delay-line corrections");
    require(n_clamp, 20, "clamped codes");
    require(n_set1, 20, "SET_ID frames");
    require(n_pointuse, 3, "configuration switches");
    require(n_tmr, 5, "register upsets reported");
    require(n_strobe_flips, 2, "strobe copy upsets");
    require(n_fixed, 1, "fixed frame");
    require(n_boundary, 2, "threshold boundary frames");
    $display("tb_sl_frame: %0d cycles, %0d data frames, %0d anomalies, %0d warm-up, %0d repeated,",
             checks, n_data, n_anomaly, n_warm, n_repeat);
    $display("tb_sl_frame: %0d dropped, %0d stamp mismatches, %0d corrections, %0d upsets reported",
             n_drop, n_stamp_err, n_ecc, n_tmr);
    if (errors == 0) $display("tb_sl_frame: PASS");
    else $display("tb_sl_frame: FAIL (%0d errors)", errors);
    $finish;
  endtask

  initial begin
    logic [191:0] padded;
    // Leading zeros leave a zero-initialized CRC unchanged, so the catalogue
    // check string can sit at the low end of the frame.
    padded = '0;
    padded[79:8] = "123456789";
    if (crc_serial(padded) != CrcCheckValue) begin
      $display("FAIL model CRC check value %h", crc_serial(padded));
      errors++;
    end
    if (crc_serial(FixedFrame) != FixedFrame[7:0] || stamp_frame(12'h000) != WarmFrame) begin
      $display("FAIL model CRC of the reference frames");
      errors++;
    end
    active_cfg = reset_cfg();
    held_frame = '0;
    fcfg = '0;
    acc = '0;
    for (int i = 0; i < 16; i++)
    dline[i] = '{written: 1'b0, valid: 1'b0, stamp: '0, frame: '0, flips: 0};
    drive_inputs();
    rst_n = '1;
    #0.5 rst_n = '0;
    reset_hold = 4;
    #200000;
    $display("FAIL timeout");
    $display("tb_sl_frame: FAIL");
    $finish;
  end

endmodule
