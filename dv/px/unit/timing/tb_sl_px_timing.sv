// Self-checking test of the pixel timing unit against a crossing-level model.
`timescale 1ns / 1ps
module tb_sl_px_timing;
  import sl_px_pkg::*;

  localparam int unsigned SlotCycles = 8;
  localparam int unsigned Ring = 1024;  // model BX ring, in crossings
  localparam int unsigned LabelDepth = 32;
  localparam logic [7:0] CodeIdle = 8'h00;
  localparam logic [7:0] CodeOrbitStart = 8'h1E;
  localparam logic [7:0] CodeCounterReset = 8'h33;
  localparam logic [7:0] CodeTrigger = 8'h4B;
  localparam logic [7:0] CodeResync = 8'h55;
  localparam logic [7:0] CodeLinkReset = 8'h2D;
  localparam logic [2:0] StaggeredLate[4] = '{3'b110, 3'b001, 3'b100, 3'b011};

  typedef enum int {
    CmdNone,
    CmdOrbitStart,
    CmdCounterReset,
    CmdTrigger,
    CmdResync
  } cmd_e;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1.562 clk = ~clk;

  logic [2:0] rst_n;
  logic rst_vote;
  logic bx_marker;
  logic [7:0] fcmd;
  sl_px_rcfg_t rcfg_shadow;
  sl_px_tick_t [2:0] tick;
  sl_px_rcfg_t [2:0] rcfg;
  sl_px_cmd_t [2:0] cmd;
  sl_px_trig_t [2:0] trig;
  sl_px_close_t [2:0] close;
  logic [BxW-1:0] close_bx;
  logic [TsW-1:0] ts;
  logic running;
  logic [BxW-1:0] bx;
  logic [OrbitW-1:0] orbit;
  logic [EventW-1:0] event_count;
  logic cfg_refused;
  sl_px_evt_t evt;

  assign rst_vote = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);

  sl_px_timing #(
      .CFG(SL_PX_CFG)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rst_vote_ni  (rst_vote),
      .bx_marker_i  (bx_marker),
      .fcmd_i       (fcmd),
      .rcfg_shadow_i(rcfg_shadow),
      .tick_o       (tick),
      .rcfg_o       (rcfg),
      .cmd_o        (cmd),
      .trig_o       (trig),
      .close_o      (close),
      .close_bx_o   (close_bx),
      .ts_o         (ts),
      .running_o    (running),
      .bx_o         (bx),
      .orbit_o      (orbit),
      .event_count_o(event_count),
      .cfg_refused_o(cfg_refused),
      .evt_o        (evt)
  );

  // ERRORS
  int errors = 0;
  longint t_now = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("FAIL t=%0d %s", t_now, msg);
  endfunction

  // CODE TABLE
  // The (8,4) extended Hamming code is linear and holds the all-ones word,
  // so the named codewords and 0xFF span it.
  logic [7:0] codes[16];

  function automatic void build_codes();
    logic [7:0] basis[4];
    basis = '{CodeOrbitStart, CodeCounterReset, CodeTrigger, 8'hFF};
    for (int i = 0; i < 16; i++) begin
      codes[i] = '0;
      for (int b = 0; b < 4; b++) if (i[b]) codes[i] ^= basis[b];
    end
  endfunction

  // KNOBS
  // The scenario writes these after a rising edge and the driver reads them
  // at the falling edge, so the two never race.
  bit marker_on = 1'b1;
  int extra_marker_phase = -1;
  bit drop_marker = 1'b0;
  bit auto_orbit = 1'b1;
  int rst_hold = 0;
  int rst_release[3] = '{0, 0, 0};  // extra reset cycles per copy
  int inject_tmr = 0;
  int inject_label = 0;  // 1 single, 2 double
  bit inject_unwritten = 1'b0;
  bit random_traffic = 1'b0;
  int trigger_rate = 0;  // percent of crossings with a TRIGGER in random traffic

  typedef struct {
    logic [7:0] code;
    logic [7:0] flip;           // bit errors on all three samples
    int         glitch_sample;  // one sample disturbed, -1 for none
    logic [7:0] glitch;
  } plan_t;
  plan_t plan[int];

  // MODEL STATE
  bit m_run;
  longint m_last_marker;
  longint m_first_t = -1;
  int m_c;  // cycle in the crossing
  int m_x;  // crossing sequence number, unwrapped
  int m_since;
  int m_bx;
  int m_orbit;
  int m_event;
  sl_px_rcfg_t m_rcfg;
  int rec_bx[Ring];
  int corrupt_kind[LabelDepth];
  int corrupt_x[LabelDepth];
  logic [7:0] drv_fcmd[SlotCycles];
  plan_t cur_plan;
  sl_px_tick_t [2:0] last_tick;
  int pll_cyc = 0;

  // Expected outputs of the next cycle
  sl_px_evt_t exp_evt;
  sl_px_cmd_t exp_cmd;
  sl_px_trig_t exp_trig;
  bit exp_refused;

  // Statistics, to show that each case was reached
  int n_corrected = 0;
  int n_detected = 0;
  int n_orbit_err = 0;
  int n_phase = 0;
  int n_label_single = 0;
  int n_label_double = 0;
  int n_refused = 0;
  int n_accepted = 0;
  int n_triggers = 0;
  int n_resets = 0;
  int n_tmr = 0;
  int n_event_wrap = 0;
  int n_since_sat = 0;

  function automatic int ridx(int x);
    return ((x % Ring) + Ring) % Ring;
  endfunction

  function automatic int mod(int v, int m);
    return ((v % m) + m) % m;
  endfunction

  function automatic void model_reset();
    m_run = 1'b0;
    m_last_marker = -100;
    m_c = 0;
    m_x = 0;
    m_since = 0;
    m_bx = 0;
    m_orbit = 0;
    m_event = 0;
    m_rcfg = RcfgReset;
    exp_evt = '0;
    exp_cmd = '0;
    exp_trig = '0;
    exp_refused = 1'b0;
    for (int i = 0; i < LabelDepth; i++) corrupt_kind[i] = 0;
    plan.delete();
  endfunction

  // Configuration rules of the specification
  function automatic bit config_ok(sl_px_rcfg_t c);
    int l;
    int w;
    int d;
    l = int'(c.latency);
    w = int'(c.window);
    d = int'(c.drain);
    return l >= 16 && l <= 500 && w >= 1 && w <= 4 && d <= 24 && l >= d + w + 3 &&
        c.busy_level >= 1 && c.busy_level <= 32 && c.orbit_len >= 16;
  endfunction

  // Nearest codeword, by distance
  function automatic void decode_model(input logic [7:0] v, output cmd_e command, output bit corr,
                                       output bit det);
    int best;
    best = -1;
    for (int j = 0; j < 16; j++) begin
      if ($countones(v ^ codes[j]) <= 1) best = j;
    end
    corr = best >= 0 && v != codes[best];
    det = best < 0;
    command = CmdNone;
    if (best >= 0) begin
      case (codes[best])
        CodeOrbitStart: command = CmdOrbitStart;
        CodeCounterReset: command = CmdCounterReset;
        CodeTrigger: command = CmdTrigger;
        CodeResync: command = CmdResync;
        default: command = CmdNone;
      endcase
    end
  endfunction

  // MODEL STEP
  // Called between the edges with the inputs of the coming rising edge. It
  // moves the model to the state the DUT shows after that edge.
  task automatic model_step();
    sl_px_evt_t n_evt;
    sl_px_cmd_t n_cmd;
    sl_px_trig_t n_trig;
    bit refuse_pulse;
    logic [7:0] voted;
    cmd_e command;
    bit corr;
    bit det;
    int nbx;
    int b;
    int idx;

    n_evt = '0;
    n_cmd = '0;
    n_trig = '0;
    refuse_pulse = 1'b0;

    if (rst_n != 3'b111) begin
      model_reset();
      // Two copies out of reset take the marker
      if ($countones(rst_n) >= 2 && bx_marker) m_last_marker = t_now;
      return;
    end

    // First slot
    if (!m_run && bx_marker) begin
      if (t_now - m_last_marker == SlotCycles) begin
        m_run = 1'b1;
        m_first_t = t_now;
        m_x = 0;
        m_c = 0;
        rec_bx[0] = 0;
        for (int k = 0; k < 3; k++) begin
          if (last_tick[k] != '0) fail($sformatf("first slot cycle 0 shows tick %p", last_tick[k]));
        end
      end
      m_last_marker = t_now;
    end

    if (m_run) begin
      if (bx_marker && m_c != 0) begin
        n_evt[EvPhaseError] = 1'b1;
        n_phase++;
      end

      // Label corrections, for rows at or after the start
      if (m_c == 2 && m_since > int'(m_rcfg.drain)) begin
        b   = m_x - int'(m_rcfg.drain) - 1;
        idx = mod(b, LabelDepth);
        if (corrupt_kind[idx] != 0 && corrupt_x[idx] == b) begin
          n_evt[EvBufSingle] = corrupt_kind[idx] == 1;
          n_evt[EvBufDouble] = corrupt_kind[idx] == 2;
          n_label_single += int'(corrupt_kind[idx] == 1);
          n_label_double += int'(corrupt_kind[idx] == 2);
        end
      end

      if (m_c == SlotCycles - 1) begin
        voted = (drv_fcmd[4] & drv_fcmd[5]) | (drv_fcmd[5] & drv_fcmd[6]) |
            (drv_fcmd[4] & drv_fcmd[6]);
        decode_model(voted, command, corr, det);
        n_evt[EvFcmdCorrected] = corr;
        n_evt[EvFcmdDetected]  = det;
        n_corrected += int'(corr);
        n_detected += int'(det);

        // Crossing boundary
        nbx = (command == CmdOrbitStart || m_bx >= int'(m_rcfg.orbit_len) - 1) ? 0 : m_bx + 1;
        if (command == CmdOrbitStart && m_bx != int'(m_rcfg.orbit_len) - 1) begin
          n_evt[EvOrbitError] = 1'b1;
          n_orbit_err++;
        end
        if (command == CmdCounterReset) m_orbit = 0;
        else if (nbx == 0 && m_bx != 0) m_orbit = mod(m_orbit + 1, 1 << OrbitW);
        if (command == CmdTrigger) begin
          n_evt[EvTrigger] = 1'b1;
          n_trig.valid = 1'b1;
          n_trig.crossing = TsW'(mod(m_x - int'(m_rcfg.latency), 1 << TsW));
          n_trig.number = EventW'(m_event);
          n_triggers++;
          if (m_event == (1 << EventW) - 1) n_event_wrap++;
          m_event = mod(m_event + 1, 1 << EventW);
        end
        if (command == CmdCounterReset) begin
          n_cmd.counter_reset = 1'b1;
          m_event = 0;
        end
        if (command == CmdResync) begin
          n_evt[EvResync] = 1'b1;
          n_cmd.resync = 1'b1;
          m_event = 0;
          if (config_ok(rcfg_shadow)) begin
            m_rcfg = rcfg_shadow;
            n_accepted++;
          end else begin
            refuse_pulse = 1'b1;
            n_refused++;
          end
        end
        if (m_since == 1023) n_since_sat++;
        m_since = command == CmdResync ? 0 : (m_since < 1023 ? m_since + 1 : 1023);
        m_x++;
        m_bx = nbx;
        m_c = 0;
        rec_bx[ridx(m_x)] = m_bx;
      end else begin
        m_c++;
        // The label of the crossing is rewritten in its cycle 1
        if (m_c == 1 && corrupt_kind[mod(
                m_x, LabelDepth
            )] != 0 && corrupt_x[mod(
                m_x, LabelDepth
            )] != m_x)
          corrupt_kind[mod(m_x, LabelDepth)] = 0;
      end
    end

    exp_evt = n_evt;
    exp_cmd = n_cmd;
    exp_trig = n_trig;
    exp_refused = refuse_pulse;
  endtask

  // CHECKS
  task automatic check_outputs();
    sl_px_close_t exp_close;
    int b;
    int idx;
    last_tick = tick;
    if (rst_n != 3'b111) return;

    if (running !== m_run) fail($sformatf("running %b, expected %b", running, m_run));
    if (evt !== exp_evt) fail($sformatf("evt %h, expected %h", evt, exp_evt));
    if (cfg_refused !== exp_refused) fail($sformatf("cfg_refused %b", cfg_refused));
    exp_close.valid = m_run && m_since > int'(m_rcfg.drain);
    exp_close.row   = TsW'(mod(m_x - int'(m_rcfg.drain) - 1, 1 << TsW));
    for (int k = 0; k < 3; k++) begin
      if (tick[k].running !== m_run) fail($sformatf("tick[%0d].running %b", k, tick[k].running));
      if (rcfg[k] !== m_rcfg) fail($sformatf("rcfg[%0d] %p, expected %p", k, rcfg[k], m_rcfg));
      if (cmd[k] !== exp_cmd) fail($sformatf("cmd[%0d] %p, expected %p", k, cmd[k], exp_cmd));
      if (trig[k] !== exp_trig) fail($sformatf("trig[%0d] %p, expected %p", k, trig[k], exp_trig));
    end
    if (!m_run) begin
      if (ts !== '1) fail($sformatf("ts %0d before the first slot", ts));
      return;
    end

    if (ts !== TsW'(mod(m_x, 1 << TsW))) fail($sformatf("ts %0d, expected %0d", ts, mod(m_x, 512)));
    if (bx !== BxW'(m_bx)) fail($sformatf("bx %0d, expected %0d", bx, m_bx));
    if (orbit !== OrbitW'(m_orbit)) fail($sformatf("orbit %0d, expected %0d", orbit, m_orbit));
    if (event_count !== EventW'(m_event))
      fail($sformatf("event count %0d, expected %0d", event_count, m_event));
    for (int k = 0; k < 3; k++) begin
      if (tick[k].cyc !== CycleW'(m_c) || tick[k].seq !== TsW'(mod(
              m_x, 1 << TsW
          )) || tick[k].since !== SinceW'(m_since))
        fail($sformatf(
             "tick[%0d] %p, expected seq %0d cyc %0d since %0d",
             k,
             tick[k],
             mod(
                 m_x, 512
             ),
             m_c,
             m_since
             ));
      if (close[k] !== exp_close)
        fail($sformatf("close[%0d] %p, expected %p", k, close[k], exp_close));
    end
    if (exp_close.valid && m_c >= 2) begin
      b   = m_x - int'(m_rcfg.drain) - 1;
      idx = mod(b, LabelDepth);
      if (!(corrupt_kind[idx] == 2 && corrupt_x[idx] == b) && close_bx !== BxW'(rec_bx[ridx(b)]))
        fail($sformatf("close_bx %0d for crossing %0d, expected %0d", close_bx, b, rec_bx[ridx(b)]
             ));
    end
  endtask

  // INPUT DRIVER
  // Inputs change at the falling edge and hold for the cycle that ends at the
  // next rising edge.
  task automatic drive_inputs();
    logic [7:0] v;
    int r;

    if (rst_hold > 0) begin
      rst_n = 3'b000;
      rst_hold--;
    end else begin
      for (int k = 0; k < 3; k++) begin
        rst_n[k] = rst_release[k] == 0;
        if (rst_release[k] > 0) rst_release[k]--;
      end
    end

    // Bunch-phase marker
    bx_marker = marker_on && pll_cyc == 0 && !drop_marker;
    if (pll_cyc == 0) drop_marker = 1'b0;
    if (extra_marker_phase == pll_cyc) begin
      bx_marker = 1'b1;
      extra_marker_phase = -1;
    end

    // Fast command, stable from cycle 3 to 7 and arbitrary elsewhere
    if (pll_cyc == 0) begin
      cur_plan = '{code: CodeIdle, flip: 8'h00, glitch_sample: -1, glitch: 8'h00};
      if (m_run && plan.exists(m_x)) begin
        cur_plan = plan[m_x];
        plan.delete(m_x);
      end else if (m_run && auto_orbit && m_bx == int'(m_rcfg.orbit_len) - 1) begin
        cur_plan.code = CodeOrbitStart;
      end else if (m_run && random_traffic) begin
        r = $urandom_range(99);
        if (r < trigger_rate) cur_plan.code = CodeTrigger;
        else if (r < trigger_rate + 2) cur_plan.code = CodeCounterReset;
        else if (r < trigger_rate + 3) cur_plan.code = CodeOrbitStart;
        else if (r < trigger_rate + 4) cur_plan.code = codes[$urandom_range(15)];
        if ($urandom_range(19) == 0) cur_plan.flip = 8'(1 << $urandom_range(7));
        else if ($urandom_range(39) == 0) cur_plan.flip = 8'($urandom());
        if ($urandom_range(9) == 0) begin
          cur_plan.glitch_sample = $urandom_range(2);
          cur_plan.glitch = 8'($urandom());
        end
      end
    end
    if (pll_cyc >= 3 && pll_cyc <= 7) begin
      v = cur_plan.code ^ cur_plan.flip;
      if (cur_plan.glitch_sample == pll_cyc - 4) v ^= cur_plan.glitch;
    end else begin
      v = 8'($urandom());
    end
    fcmd = v;
    drv_fcmd[pll_cyc] = v;
  endtask

  // FAULT INJECTION, between the edges
  task automatic inject();
    int idx;
    int field;
    if (inject_tmr != 0 && m_run && rst_n == 3'b111 && m_c == inject_tmr % SlotCycles) begin
      field = $urandom_range(3);
      case (field)
        0: begin
          idx = $urandom_range($bits(dut.u_count.u_xing.g_copy[0].copy_q) - 1);
          dut.u_count.u_xing.g_copy[1].copy_q[idx] = !dut.u_count.u_xing.g_copy[1].copy_q[idx];
        end
        1: begin
          idx = $urandom_range($bits(dut.u_count.u_phase.u_state.g_copy[0].copy_q) - 1);
          dut.u_count.u_phase.u_state.g_copy[2].copy_q[idx] = !dut.u_count.u_phase.u_state.g_copy[2].copy_q[idx];
        end
        2: begin
          idx = $urandom_range($bits(dut.u_count.u_pulse.g_copy[0].copy_q) - 1);
          dut.u_count.u_pulse.g_copy[0].copy_q[idx] = !dut.u_count.u_pulse.g_copy[0].copy_q[idx];
        end
        default: begin
          idx = $urandom_range($bits(dut.u_rcfg.u_rcfg.g_copy[0].copy_q) - 1);
          dut.u_rcfg.u_rcfg.g_copy[1].copy_q[idx] = !dut.u_rcfg.u_rcfg.g_copy[1].copy_q[idx];
        end
      endcase
      exp_evt[EvTmrTiming] = 1'b1;
      n_tmr++;
      inject_tmr = 0;
    end
    // A label already written in this crossing
    if (inject_label != 0 && m_run && m_c == 3) begin
      idx = mod(m_x, LabelDepth);
      dut.u_label.u_ram.mem_q[idx][2] = !dut.u_label.u_ram.mem_q[idx][2];
      if (inject_label == 2) dut.u_label.u_ram.mem_q[idx][9] = !dut.u_label.u_ram.mem_q[idx][9];
      corrupt_kind[idx] = inject_label;
      corrupt_x[idx] = m_x;
      inject_label = 0;
    end
    // Labels from before a reset must not count corrections
    if (inject_unwritten && !m_run && rst_n == 3'b111) begin
      for (int i = 0; i < LabelDepth; i++) begin
        dut.u_label.u_ram.mem_q[i][5] = !dut.u_label.u_ram.mem_q[i][5];
      end
      inject_unwritten = 0;
    end
  endtask

  // MAIN LOOP
  initial begin
    rst_n = 3'b000;
    fcmd = '0;
    bx_marker = 1'b0;
    rcfg_shadow = RcfgReset;
    build_codes();
    model_reset();
    last_tick = '0;
    forever begin
      @(negedge clk);
      check_outputs();
      drive_inputs();
      model_step();
      inject();
      t_now++;
      pll_cyc = (pll_cyc + 1) % SlotCycles;
    end
  end

  // TESTBENCH ASSERTIONS
  // On the majority of the copies, since the test plants upsets in single copies
  sl_px_cmd_t cmd_vote;
  logic trig_vote;
  logic [CycleW-1:0] cyc_vote;
  assign cmd_vote = (cmd[0] & cmd[1]) | (cmd[1] & cmd[2]) | (cmd[0] & cmd[2]);
  assign trig_vote = (trig[0].valid & trig[1].valid) | (trig[1].valid & trig[2].valid) |
      (trig[0].valid & trig[2].valid);
  assign cyc_vote = (tick[0].cyc & tick[1].cyc) | (tick[1].cyc & tick[2].cyc) |
      (tick[0].cyc & tick[2].cyc);

  a_pulses_in_cycle_0 :
  assert property (@(posedge clk) disable iff (rst_n != 3'b111)
    (cmd_vote != '0 || trig_vote || cfg_refused) |-> cyc_vote == '0 && running);
  // ts leaves 511 in cycle 1 of the first slot, when the marker has been seen
  a_ts_steps :
  assert property (@(posedge clk) disable iff (rst_n != 3'b111) $changed(
      ts
  ) |-> ts == $past(
      ts
  ) + 1'b1 && (cyc_vote == '0 || ts == '0));
  a_close_bx_held :
  assert property (@(posedge clk) disable iff (rst_n != 3'b111)
    running && cyc_vote > 3'd2 |-> $stable(
      close_bx
  ));

  // SCENARIO HELPERS
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #0.3;
  endtask

  task automatic crossings(int n);
    cycles(n * SlotCycles);
  endtask

  task automatic wait_run();
    int guard = 0;
    while (!m_run && guard < 200) begin
      cycles(1);
      guard++;
    end
    if (!m_run) fail("slots did not start");
  endtask

  // Waits until the model is in cycle 2 of a crossing with the given BX
  task automatic wait_bx(int b);
    int guard = 0;
    while (!(m_run && m_bx == b && m_c == 2) && guard < 200000) begin
      cycles(1);
      guard++;
    end
    if (guard >= 200000) fail($sformatf("BX %0d not reached", b));
  endtask

  task automatic send(int x, logic [7:0] code, logic [7:0] flip = 8'h00, int gsample = -1,
                      logic [7:0] glitch = 8'h00);
    plan[x] = '{code: code, flip: flip, glitch_sample: gsample, glitch: glitch};
  endtask

  // RESYNC two crossings ahead with the given shadow set
  task automatic resync_with(sl_px_rcfg_t c, bit expect_ok);
    int accepted_before;
    sl_px_rcfg_t active;
    accepted_before = n_accepted;
    active = m_rcfg;
    rcfg_shadow = c;
    send(m_x + 2, CodeResync);
    crossings(4);
    if ((n_accepted != accepted_before) != expect_ok)
      fail($sformatf(
           "RESYNC with %p: accepted %0d, expected %b", c, n_accepted - accepted_before, expect_ok
           ));
    if (rcfg[0] !== (expect_ok ? c : active))
      fail($sformatf("active set %p after RESYNC", rcfg[0]));
  endtask

  function automatic sl_px_rcfg_t cfg(int l, int w, int d, int busy, int n);
    sl_px_rcfg_t c;
    c = RcfgReset;
    c.latency = LatencyW'(l);
    c.window = WindowW'(w);
    c.drain = DrainW'(d);
    c.busy_level = LevelW'(busy);
    c.orbit_len = BxW'(n);
    c.group_mask = NumGroups'($urandom());
    c.size_limit = LimitW'($urandom());
    return c;
  endfunction

  // SCENARIO
  initial begin
    sl_px_rcfg_t good;
    int x;
    logic [7:0] named[6];
    named = '{CodeIdle, CodeOrbitStart, CodeCounterReset, CodeTrigger, CodeResync, CodeLinkReset};

    // Codeword table sanity: minimum distance four
    #1;
    for (int i = 0; i < 16; i++)
    for (int j = i + 1; j < 16; j++)
    if ($countones(codes[i] ^ codes[j]) < 4) fail("codeword table distance");
    foreach (named[i]) begin
      bit found;
      found = 1'b0;
      for (int j = 0; j < 16; j++) found |= codes[j] == named[i];
      if (!found) fail($sformatf("code %h not in the codeword table", named[i]));
    end

    // Start-up with markers during reset, a stray marker and a missing one.
    // Markers come in cycles 0, 8, 16 and so on. Reset ends in cycle 7, the
    // stray marker is in cycle 13 and the one in cycle 24 is dropped, so the
    // first pair 8 cycles apart ends in cycle 40.
    rst_hold = 7;
    cycles(10);
    extra_marker_phase = 5;
    cycles(15);
    drop_marker = 1'b1;
    wait_run();
    if (m_first_t != 40) fail($sformatf("first slot in cycle %0d, expected 40", m_first_t));
    crossings(30);

    // Fast commands: corrected, detected, reserved and glitched samples
    $display("fast commands from t=%0d", t_now);
    send(m_x + 2, CodeIdle, 8'h04);
    send(m_x + 3, CodeLinkReset, 8'h80);
    send(m_x + 4, CodeIdle, 8'h41);
    send(m_x + 5, CodeCounterReset, 8'h00, 1, 8'hFF);
    send(m_x + 6, codes[9]);
    send(m_x + 7, codes[12], 8'h10);
    send(m_x + 8, CodeTrigger, 8'h20);
    send(m_x + 9, CodeTrigger, 8'h00, 0, 8'h4B);
    send(m_x + 10, 8'h5A);
    send(m_x + 11, CodeTrigger, 8'h03);
    send(m_x + 12, CodeResync, 8'h01);
    send(m_x + 13, CodeTrigger);
    crossings(16);

    // Phase errors and label upsets while the slot runs
    extra_marker_phase = 3;
    crossings(2);
    extra_marker_phase = 7;
    drop_marker = 1'b1;
    crossings(2);
    inject_label = 1;
    crossings(40);
    inject_label = 2;
    crossings(40);

    // Accepted and refused sets, each rule at and past its limit
    $display("configuration from t=%0d", t_now);
    good = cfg(40, 3, 10, 8, 100);
    resync_with(good, 1'b1);
    crossings(30);
    resync_with(cfg(15, 1, 0, 8, 100), 1'b0);
    resync_with(cfg(501, 1, 0, 8, 100), 1'b0);
    resync_with(cfg(100, 0, 0, 8, 100), 1'b0);
    resync_with(cfg(100, 5, 0, 8, 100), 1'b0);
    resync_with(cfg(100, 2, 25, 8, 100), 1'b0);
    resync_with(cfg(30, 4, 24, 8, 100), 1'b0);
    resync_with(cfg(100, 2, 10, 0, 100), 1'b0);
    resync_with(cfg(100, 2, 10, 33, 100), 1'b0);
    resync_with(cfg(100, 2, 10, 8, 15), 1'b0);
    resync_with(cfg(31, 4, 24, 32, 16), 1'b1);
    crossings(40);
    resync_with(cfg(16, 1, 0, 1, 4095), 1'b1);
    crossings(20);
    resync_with(cfg(500, 2, 7, 24, 60), 1'b1);
    crossings(100);

    // Shadow changed in the crossing of the RESYNC, before and after cycle 7
    send(m_x + 1, CodeResync);
    cycles(SlotCycles + (SlotCycles - 1 - m_c) - 2);
    rcfg_shadow = cfg(200, 1, 3, 5, 80);
    cycles(4);
    rcfg_shadow = cfg(300, 1, 3, 5, 80);
    crossings(2);
    if (m_rcfg.latency != 200) fail("shadow of cycle 7 not the one applied");
    crossings(20);

    // Early and late ORBIT_START with N = 80, then COUNTER_RESET
    $display("orbit from t=%0d", t_now);
    wait_bx(30);
    send(m_x + 1, CodeOrbitStart);
    send(m_x + 2, CodeOrbitStart);
    crossings(4);
    auto_orbit = 1'b0;
    wait_bx(79);
    crossings(3);
    send(m_x + 1, CodeOrbitStart);
    crossings(3);
    auto_orbit = 1'b1;
    send(m_x + 2, CodeTrigger);
    send(m_x + 3, CodeCounterReset);
    send(m_x + 4, CodeTrigger);
    crossings(6);

    // TMR upsets in every register group
    $display("upsets from t=%0d", t_now);
    for (int i = 0; i < 24; i++) begin
      inject_tmr = 8 + i % SlotCycles;
      crossings(3);
    end

    // Reset while running, with upsets in labels not written since
    rst_hold = 2;
    cycles(4);
    inject_unwritten = 1'b1;
    wait_run();
    crossings(60);
    resync_with(cfg(80, 2, 24, 24, 80), 1'b1);
    crossings(60);

    // Event numbers through their wrap
    $display("trigger numbering from t=%0d", t_now);
    for (x = m_x + 2; x < m_x + 2 + 65540; x++) send(x, CodeTrigger);
    crossings(65545);

    // Random traffic with resets at random phases
    $display("random traffic from t=%0d", t_now);
    random_traffic = 1'b1;
    trigger_rate   = 30;
    for (int i = 0; i < 40; i++) begin
      crossings($urandom_range(200, 1500));
      if (i % 3 == 0) begin
        rcfg_shadow = cfg(
            $urandom_range(
                10, 510
            ),
            $urandom_range(
                0, 5
            ),
            $urandom_range(
                0, 27
            ),
            $urandom_range(
                0, 34
            ),
            $urandom_range(
                14, 200)
        );
        send(m_x + 2, CodeResync);
      end else if (i % 3 == 1) begin
        cycles($urandom_range(SlotCycles - 1));
        rst_hold = $urandom_range(1, 4);
        for (int k = 0; k < 3; k++) rst_release[k] = $urandom_range(1);
        n_resets++;
        cycles(12);
        wait_run();
      end else begin
        inject_tmr   = SlotCycles + $urandom_range(SlotCycles - 1);
        inject_label = $urandom_range(1, 2);
      end
    end
    random_traffic = 1'b0;

    // Staggered releases while markers run
    foreach (StaggeredLate[i]) begin
      $display("staggered release, late copies %b, from t=%0d", StaggeredLate[i], t_now);
      for (int k = 0; k < 3; k++) rst_release[k] = int'(StaggeredLate[i][k]);
      rst_hold = (SlotCycles - pll_cyc) % SlotCycles + SlotCycles;
      cycles(SlotCycles + 2);
      wait_run();
      crossings(1100);
      n_resets++;
    end

    if (n_corrected < 3 || n_detected < 3 || n_orbit_err < 2 || n_phase < 2 ||
        n_label_single < 2 || n_label_double < 2 || n_refused < 9 || n_accepted < 5 ||
        n_event_wrap < 1 || n_resets < 10 || n_tmr < 30 || n_since_sat < 1)
      fail($sformatf(
           "cases not reached: corr %0d det %0d oerr %0d phase %0d single %0d double %0d refused %0d accepted %0d wrap %0d resets %0d tmr %0d since %0d",
           n_corrected,
           n_detected,
           n_orbit_err,
           n_phase,
           n_label_single,
           n_label_double,
           n_refused,
           n_accepted,
           n_event_wrap,
           n_resets,
           n_tmr,
           n_since_sat
           ));
    $display("triggers %0d, corrected %0d, detected %0d, refused %0d, accepted %0d", n_triggers,
             n_corrected, n_detected, n_refused, n_accepted);
    if (errors == 0) $display("tb_sl_px_timing: PASS");
    else $display("tb_sl_px_timing: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL timeout");
    $display("tb_sl_px_timing: FAIL");
    $finish;
  end

endmodule
