// Self-checking test of the timing unit against a crossing-level model.
`timescale 1ns / 1ps
module tb_sl_timing;
  import sl_pkg::*;

  localparam int unsigned SlotCycles = 11;
  localparam int unsigned ReloadWindow = 25;
  localparam int unsigned Warmup = 32;
  localparam int unsigned Ring = 1024;  // model record ring, in crossings
  localparam logic [7:0] Codes[16] = '{
      8'h00,
      8'h1E,
      8'h2D,
      8'h33,
      8'h4B,
      8'h55,
      8'h66,
      8'h78,
      8'h87,
      8'h99,
      8'hAA,
      8'hB4,
      8'hCC,
      8'hD2,
      8'hE1,
      8'hFF
  };
  localparam int CmdOs = 1;  // index in Codes
  localparam int CmdLr = 2;
  localparam int CmdCr = 3;
  localparam sl_tcfg_t TcfgReset = '{latency: 5'd16, align: 4'd8, orbit_len: 12'd3564};
  localparam logic [2:0] StaggeredLate[4] = '{3'b110, 3'b001, 3'b100, 3'b011};

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1.136 clk = ~clk;

  logic [2:0] rst_n;
  logic [7:0] fcmd;
  logic bx_marker;
  sl_tcfg_t tcfg_shadow;
  logic [2:0] commit_req;
  sl_store_sts_t store_sts;
  logic [2:0] pointuse_done;
  sl_tick_t [2:0] tick;
  sl_tcfg_t [2:0] tcfg;
  logic [2:0][SeqW-1:0] rd_seq;
  sl_xrec_t rd_xrec;
  logic [2:0][15:0] sync_hist;
  logic [2:0] link_reset;
  sl_slot_e [2:0] slot;
  logic [2:0] cfg_switch;
  logic [2:0][SeqW-1:0] wr_seq;
  logic [2:0][SeqW-1:0] out_seq;
  sl_xrec_t out_xrec;
  logic [2:0] out_warm;
  sl_store_cmd_t store_cmd;
  sl_commit_e commit_state;
  logic [2:0] pending;
  logic [1:0] commit_err;
  logic loaded;
  logic set_id;
  logic running;
  logic [BxW-1:0] bx;
  logic [OrbitW-1:0] orbit;
  sl_evt_t evt;

  sl_timing dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fcmd_i         (fcmd),
      .bx_marker_i    (bx_marker),
      .tcfg_shadow_i  (tcfg_shadow),
      .commit_req_i   (commit_req),
      .store_sts_i    (store_sts),
      .pointuse_done_i(pointuse_done),
      .tick_o         (tick),
      .tcfg_o         (tcfg),
      .rd_seq_o       (rd_seq),
      .rd_xrec_o      (rd_xrec),
      .sync_hist_o    (sync_hist),
      .link_reset_o   (link_reset),
      .slot_o         (slot),
      .cfg_switch_o   (cfg_switch),
      .wr_seq_o       (wr_seq),
      .out_seq_o      (out_seq),
      .out_xrec_o     (out_xrec),
      .out_warm_o     (out_warm),
      .store_cmd_o    (store_cmd),
      .commit_o       (commit_state),
      .pending_o      (pending),
      .commit_err_o   (commit_err),
      .loaded_o       (loaded),
      .set_id_o       (set_id),
      .running_o      (running),
      .bx_o           (bx),
      .orbit_o        (orbit),
      .evt_o          (evt)
  );

  // ERRORS
  int errors = 0;
  longint t_now = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("FAIL t=%0d %s", t_now, msg);
  endfunction

  // KNOBS
  // The scenario writes these after a rising edge and the driver reads them
  // at the falling edge, so the two never race.
  bit         marker_on = 1'b1;
  int         extra_marker_phase = -1;
  bit         drop_marker = 1'b0;
  bit         auto_orbit = 1'b1;
  int         rst_hold = 0;
  int         rst_release[3] = '{0, 0, 0};  // extra reset cycles per copy
  bit         req_now = 1'b0;
  int         req_delay = -1;  // driver cycles until a request, -1 for none
  logic [2:0] req_mask = 3'b111;
  int         inject_tmr = 0;
  int         inject_hist = 0;  // 1 single, 2 double
  bit         inject_unwritten = 1'b0;
  int         check_delay = 40;
  bit         check_fails = 1'b0;
  int         load_delay = 256;
  bit         load_fails = 1'b0;
  int         copy_delay = 260;
  int         point_delay = 4 * SlotCycles + 8;
  logic [2:0] point_mask = 3'b111;
  int         stray_delay = -1;  // one pointuse copy raised alone, after the switch
  logic [2:0] stray_mask = 3'b000;
  int         init_cycles = 512;
  int         init_skew[3] = '{0, 0, 0};  // per copy, extra cycles before init_done

  // Planned fast commands by model crossing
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
  int m_x;
  int m_c;
  int m_bx;
  int m_orbit;
  bit m_oerr;
  int m_cmd;
  sl_tcfg_t m_tcfg;
  int rec_bx[Ring];
  bit rec_sync[Ring];
  bit rec_oerr[Ring];
  int rec_rdseq[Ring];
  sl_slot_e seen_slot[Ring];
  int corrupt[16];
  logic [7:0] drv_fcmd[SlotCycles];
  plan_t cur_plan;
  sl_tick_t [2:0] last_tick;

  sl_commit_e m_state;
  bit m_load_seen;
  bit m_copy_seen;
  bit m_point_seen;
  bit m_check_started;
  bit m_switched;
  bit m_loaded;
  bit m_set_id;
  int m_bnd_x;
  int m_xw;
  int m_x0;
  sl_slot_e m_slot;
  int commits_done = 0;

  // Expected pulses and events of the current cycle
  sl_evt_t exp_evt;
  bit exp_check;
  bit exp_swap;
  bit exp_switch;
  bit exp_link_reset;
  logic [1:0] exp_err;

  // Environment timers, -1 when idle
  int t_check = -1;
  int t_load = -1;
  int t_copy = -1;
  int t_point = -1;
  int t_stray = -1;
  int init_count = 0;

  int pll_cyc = 0;

  // Statistics, to show that each case was reached
  int n_corrected = 0;
  int n_detected = 0;
  int n_orbit_err = 0;
  int n_phase = 0;
  int n_hist_ecc = 0;
  int n_link_reset = 0;

  function automatic int ridx(int x);
    return ((x % Ring) + Ring) % Ring;
  endfunction

  function automatic int seq8(int v);
    return ((v % 256) + 256) % 256;
  endfunction

  function automatic void model_reset();
    m_run = 1'b0;
    m_last_marker = -100;
    m_x = 0;
    m_c = 0;
    m_bx = 0;
    m_orbit = 0;
    m_oerr = 1'b0;
    m_cmd = 0;
    m_tcfg = TcfgReset;
    m_state = CommitIdle;
    m_load_seen = 1'b0;
    m_copy_seen = 1'b0;
    m_point_seen = 1'b0;
    m_check_started = 1'b0;
    m_switched = 1'b0;
    m_loaded = 1'b0;
    m_set_id = 1'b0;
    m_slot = SlotUnloaded;
    m_xw = -1;
    m_x0 = -1;
    m_bnd_x = -1;
    exp_evt = '0;
    exp_check = 1'b0;
    exp_swap = 1'b0;
    exp_switch = 1'b0;
    exp_link_reset = 1'b0;
    exp_err = '0;
    for (int i = 0; i < 16; i++) corrupt[i] = 0;
    plan.delete();
  endfunction

  // Nearest codeword of the (8,4) table, by distance
  function automatic void decode_model(input logic [7:0] v, output int cmd, output bit corr,
                                       output bit det);
    int best;
    best = -1;
    for (int j = 0; j < 16; j++) begin
      if ($countones(v ^ Codes[j]) <= 1) best = j;
    end
    corr = best >= 0 && v != Codes[best];
    det  = best < 0;
    cmd  = (best >= CmdOs && best <= CmdCr) ? best : 0;
  endfunction

  function automatic void write_record(int x);
    rec_bx[ridx(x)] = m_bx;
    rec_sync[ridx(x)] = m_bx == int'(m_tcfg.orbit_len) - 1;
    rec_oerr[ridx(x)] = m_oerr;
    rec_rdseq[ridx(x)] = seq8(x - int'(m_tcfg.align));
    corrupt[x%16] = 0;
  endfunction

  function automatic sl_slot_e slot_now();
    if (m_state inside {CommitLoad, CommitSwitch}) return SlotReload;
    if (!m_loaded) return SlotUnloaded;
    return m_set_id ? SlotSet1 : SlotSet0;
  endfunction

  // MODEL STEP
  task automatic model_step();
    sl_evt_t n_evt;
    bit n_check;
    bit n_swap;
    bit n_switch;
    bit n_lr;
    logic [1:0] n_err;
    bit req;
    bit init;
    bit point;
    bit boundary;
    int n_len;
    int a_now;
    int nbx;
    bit oerr_now;
    bit window;
    sl_commit_e st;
    logic [7:0] voted;
    int cmd;
    bit corr;
    bit det;

    n_evt = '0;
    n_check = 0;
    n_swap = 0;
    n_switch = 0;
    n_lr = 0;
    n_err = '0;

    // While copies are in reset, two running copies still take a request
    req = $countones(commit_req) >= 2;
    init = $countones(store_sts.init_done) >= 2;
    point = $countones(pointuse_done) >= 2;
    // A staggered release is not an upset and counts nothing
    if (rst_n != 3'b111) begin
      st = m_state;
      model_reset();
      if ($countones(rst_n) >= 2 && (st == CommitCheck || req)) m_state = CommitCheck;
      if ($countones(rst_n) >= 2 && bx_marker) m_last_marker = t_now;
      if (init) fail("init_done during reset");
      return;
    end

    // First slot
    if (!m_run && bx_marker) begin
      if (t_now - m_last_marker == SlotCycles) begin
        m_run = 1'b1;
        m_first_t = t_now;
        m_x = 0;
        m_c = 0;
        write_record(0);
        for (int k = 0; k < 3; k++) begin
          if (last_tick[k].cyc != 0 || last_tick[k].seq != 0 || last_tick[k].run)
            fail($sformatf("first slot cycle 0 shows tick %p", last_tick[k]));
        end
      end
      m_last_marker = t_now;
    end

    st = m_state;
    boundary = m_run && m_c == SlotCycles - 1;
    n_len = int'(m_tcfg.orbit_len);
    a_now = int'(m_tcfg.align);

    if (m_run) begin
      if (bx_marker && m_c != 0) begin
        n_evt[EvPhaseError] = 1'b1;
        n_phase++;
      end

      // Fast command of this crossing
      if (m_c == 7) begin
        voted = (drv_fcmd[4] & drv_fcmd[5]) | (drv_fcmd[5] & drv_fcmd[6]) |
            (drv_fcmd[4] & drv_fcmd[6]);
        decode_model(voted, cmd, corr, det);
        m_cmd = cmd;
        n_evt[EvFcmdCorrected] = corr;
        n_evt[EvFcmdDetected] = det;
        n_corrected += int'(corr);
        n_detected += int'(det);
      end

      // History corrections, counted for entries written since the first slot
      if (m_c == 2 && m_x - a_now >= 0 && corrupt[(m_x-a_now)%16] == 1) n_evt[EvHistEcc] = 1'b1;
      if (m_c == 9 && m_x + 1 - int'(m_tcfg.latency) >= 0 &&
          corrupt[(m_x+1-int'(m_tcfg.latency))%16] == 1)
        n_evt[EvHistEcc] = 1'b1;
      n_hist_ecc += int'(n_evt[EvHistEcc]);
    end

    // Commit requests and store responses
    case (st)
      CommitIdle: begin
        if (req) begin
          m_state = CommitCheck;
          m_check_started = init;
          m_load_seen = 0;
          m_copy_seen = 0;
          m_point_seen = 0;
          m_switched = 0;
          n_check = init;
        end
      end
      CommitCheck: begin
        if (!m_check_started) begin
          m_check_started = init;
          n_check = init;
        end else if (store_sts.check_fail == 3'b111) begin
          m_state  = CommitIdle;
          n_err[0] = 1;
        end else if (store_sts.check_done == 3'b111) begin
          m_state = CommitArmed;
        end
      end
      CommitLoad: begin
        if (store_sts.load_fail == 3'b111) begin
          m_state  = CommitIdle;
          m_loaded = 0;
          n_err[1] = 1;
        end
      end
      CommitCopy: begin
        if ((m_copy_seen || store_sts.copy_done == 3'b111) && (m_point_seen || point))
          m_state = CommitIdle;
      end
      default: ;
    endcase
    if (st inside {CommitLoad, CommitSwitch, CommitCopy} && store_sts.copy_done == 3'b111)
      m_copy_seen = 1;
    if (st inside {CommitSwitch, CommitCopy} && point) m_point_seen = 1;

    // LINK_RESET pulse in the last cycle of its crossing
    if (m_run && !boundary && m_c == 9 && m_cmd == CmdLr) begin
      n_lr = 1;
      n_link_reset++;
    end

    // Crossing boundary
    if (boundary) begin
      oerr_now = m_cmd == CmdOs && m_bx != n_len - 1;
      nbx = (m_cmd == CmdOs || m_bx == n_len - 1) ? 0 : m_bx + 1;
      if (m_cmd == CmdCr) m_orbit = 0;
      else if (nbx == 0) m_orbit = (m_orbit + 1) % (1 << OrbitW);
      n_evt[EvOrbitError] = oerr_now;
      n_orbit_err += int'(oerr_now);

      // The window starts in the crossing that begins armed at BX N-25+A,
      // or at the BX 0 that an orbit error forces.
      window = st == CommitArmed && (nbx == n_len - ReloadWindow + a_now || oerr_now);
      if (window) begin
        m_state = CommitLoad;
        m_xw = m_x + 1;
        m_x0 = -1;
        n_swap = 1;
        if (!(nbx == n_len - ReloadWindow + a_now || nbx == 0)) fail("window start off its BX");
      end

      // x_0 begins with the loader done and at least A crossings after the switch
      if (st == CommitLoad && m_state == CommitLoad && m_switched &&
          (m_load_seen || store_sts.load_done == 3'b111) &&
          m_x + 1 - m_bnd_x >= int'(m_tcfg.align)) begin
        m_state = CommitSwitch;
        m_loaded = 1;
        m_set_id = !m_set_id;
        m_x0 = m_x + 1;
        n_switch = 1;
      end

      // L, A and N switch at the first BX 0 at or after x_w
      if (nbx == 0 && m_state == CommitLoad && !m_switched) begin
        m_tcfg = tcfg_shadow;
        m_switched = 1;
        m_bnd_x = m_x + 1;
      end

      if (st == CommitSwitch) m_state = CommitCopy;

      m_x++;
      m_c = 0;
      m_bx = nbx;
      m_oerr = oerr_now;
      write_record(m_x);
      m_slot = slot_now();
    end else if (m_run) begin
      m_c++;
    end
    if (st == CommitLoad && store_sts.load_done == 3'b111) m_load_seen = 1;

    exp_evt = n_evt;
    exp_check = n_check;
    exp_swap = n_swap;
    exp_switch = n_switch;
    exp_link_reset = n_lr;
    exp_err = n_err;
  endtask

  // CHECKS
  task automatic check_outputs();
    int x_rd;
    int x_out;
    logic [15:0] hist;
    last_tick = tick;
    if (rst_n != 3'b111) return;

    if (running !== m_run) fail($sformatf("running %b, expected %b", running, m_run));
    for (int k = 0; k < 3; k++) begin
      if (tick[k].run !== m_run) fail($sformatf("tick[%0d].run %b", k, tick[k].run));
      if (tcfg[k] !== m_tcfg) fail($sformatf("tcfg[%0d] %p, expected %p", k, tcfg[k], m_tcfg));
      if (pending[k] !== (m_state != CommitIdle)) fail($sformatf("pending[%0d]", k));
      if (slot[k] !== m_slot)
        fail($sformatf("slot[%0d] %s, expected %s", k, slot[k].name(), m_slot.name()));
      if (cfg_switch[k] !== exp_switch) fail($sformatf("cfg_switch[%0d] %b", k, cfg_switch[k]));
      if (store_cmd.check[k] !== exp_check) fail($sformatf("check[%0d] %b", k, store_cmd.check[k]));
      if (store_cmd.swap[k] !== exp_swap) fail($sformatf("swap[%0d] %b", k, store_cmd.swap[k]));
      if (link_reset[k] !== exp_link_reset) fail($sformatf("link_reset[%0d] %b", k, link_reset[k]));
    end
    if (commit_state !== m_state)
      fail($sformatf("commit state %s, expected %s", commit_state.name(), m_state.name()));
    if (commit_err !== exp_err) fail($sformatf("commit_err %b, expected %b", commit_err, exp_err));
    if (loaded !== m_loaded) fail($sformatf("loaded %b", loaded));
    if (set_id !== m_set_id) fail($sformatf("set_id %b", set_id));
    if (evt !== exp_evt) fail($sformatf("evt %h, expected %h", evt, exp_evt));

    if (!m_run) return;

    if (bx !== BxW'(m_bx)) fail($sformatf("bx %0d, expected %0d", bx, m_bx));
    if (orbit !== OrbitW'(m_orbit)) fail($sformatf("orbit %0d, expected %0d", orbit, m_orbit));
    x_rd  = m_x - int'(m_tcfg.align);
    x_out = m_x + 1 - int'(m_tcfg.latency);
    hist  = '0;
    for (int i = 0; i < 16; i++) begin
      if (m_x - i >= 0) hist[i] = rec_sync[ridx(m_x-i)];
    end
    for (int k = 0; k < 3; k++) begin
      if (tick[k].cyc !== CycleW'(m_c) || tick[k].seq !== SeqW'(seq8(m_x)))
        fail($sformatf(
             "tick[%0d] %0d/%0d, expected %0d/%0d", k, tick[k].seq, tick[k].cyc, seq8(m_x), m_c));
      if (rd_seq[k] !== SeqW'(seq8(x_rd))) fail($sformatf("rd_seq[%0d] %0d", k, rd_seq[k]));
      if (m_x >= 4 && wr_seq[k] !== SeqW'(rec_rdseq[ridx(m_x-4)]))
        fail($sformatf("wr_seq[%0d] %0d, expected %0d", k, wr_seq[k], rec_rdseq[ridx(m_x-4)]));
      if (m_c >= 8 && out_seq[k] !== SeqW'(seq8(x_out)))
        fail($sformatf("out_seq[%0d] %0d", k, out_seq[k]));
      if (sync_hist[k] !== hist)
        fail($sformatf("sync_hist[%0d] %h, expected %h", k, sync_hist[k], hist));
      if (out_warm[k] !== (m_x + 1 <= Warmup)) fail($sformatf("out_warm[%0d]", k));
    end
    if (m_c >= 2 && x_rd >= 0 && corrupt[x_rd%16] != 2) begin
      if (rd_xrec.bx !== BxW'(rec_bx[ridx(
              x_rd
          )]) || rd_xrec.sync !== rec_sync[ridx(
              x_rd
          )] || rd_xrec.orbit_err !== rec_oerr[ridx(
              x_rd
          )])
        fail($sformatf(
             "rd_xrec %p for crossing %0d, expected bx %0d", rd_xrec, x_rd, rec_bx[ridx(x_rd)]));
    end
    if (m_c >= 9 && x_out >= 0 && corrupt[x_out%16] != 2) begin
      if (out_xrec.bx !== BxW'(rec_bx[ridx(
              x_out
          )]) || out_xrec.sync !== rec_sync[ridx(
              x_out
          )] || out_xrec.orbit_err !== rec_oerr[ridx(
              x_out
          )])
        fail($sformatf("out_xrec %p for crossing %0d", out_xrec, x_out));
    end
    if (m_c == 5) seen_slot[ridx(m_x)] = slot[0];
  endtask

  // INPUT DRIVER
  // Inputs change at the falling edge and hold for the cycle that ends at the
  // next rising edge.
  task automatic drive_inputs();
    logic [7:0] v;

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
      cur_plan = '{code: Codes[0], flip: 8'h00, glitch_sample: -1, glitch: 8'h00};
      if (m_run && plan.exists(m_x)) begin
        cur_plan = plan[m_x];
        plan.delete(m_x);
      end else if (m_run && auto_orbit && m_bx == int'(m_tcfg.orbit_len) - 1) begin
        cur_plan.code = Codes[CmdOs];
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

    // Commit request
    if (req_delay == 0) req_now = 1'b1;
    if (req_delay >= 0) req_delay--;
    commit_req = req_now ? req_mask : 3'b000;
    req_now = 1'b0;

    // Weight store and frame builder responses
    store_sts = '0;
    pointuse_done = 3'b000;
    if (rst_n != 3'b111) init_count = 0;
    else if (init_count < 100000) init_count++;
    for (int k = 0; k < 3; k++) store_sts.init_done[k] = init_count > init_cycles + init_skew[k];
    if (t_check == 0) begin
      if (check_fails) store_sts.check_fail = 3'b111;
      else store_sts.check_done = 3'b111;
    end
    if (t_load == 0) begin
      if (load_fails) store_sts.load_fail = 3'b111;
      else begin
        store_sts.load_done = 3'b111;
        t_copy = copy_delay;
      end
    end
    if (t_copy == 0) store_sts.copy_done = 3'b111;
    if (t_point == 0) pointuse_done |= point_mask;
    if (t_stray == 0) pointuse_done |= stray_mask;
    if (t_check >= 0) t_check--;
    if (t_load >= 0) t_load--;
    if (t_copy >= 0) t_copy--;
    if (t_point >= 0) t_point--;
    if (t_stray >= 0) t_stray--;
    if (rst_n != 3'b111) begin
      t_check = -1;
      t_load  = -1;
      t_copy  = -1;
      t_point = -1;
      t_stray = -1;
    end else begin
      if (store_cmd.check == 3'b111) t_check = check_delay - 1;
      if (store_cmd.swap == 3'b111) t_load = load_delay - 1;
      if (cfg_switch == 3'b111) t_point = point_delay - 1;
      if (cfg_switch == 3'b111 && stray_delay >= 0) t_stray = stray_delay - 1;
    end
  endtask

  // FAULT INJECTION, between the edges
  task automatic inject();
    int idx;
    // One copy of the orbit counter, or of the command in the boundary cycle
    if (inject_tmr == 1) begin
      dut.u_count.u_xing.g_copy[1].copy_q[10] = !dut.u_count.u_xing.g_copy[1].copy_q[10];
      exp_evt[EvTmrTiming] = 1'b1;
      inject_tmr = 0;
    end else if (inject_tmr == 2 && m_run && m_c == 0) begin
      dut.u_count.u_xing.g_copy[1].copy_q[1:0] = 2'(CmdLinkReset);
      exp_evt[EvTmrTiming] = m_cmd != CmdLr;
      inject_tmr = 0;
    end
    if (inject_hist != 0 && m_run && m_c == 5 && m_x >= 3) begin
      idx = (m_x - 3) % 16;
      dut.u_hist.u_ram.mem_q[idx][3] = !dut.u_hist.u_ram.mem_q[idx][3];
      if (inject_hist == 2) dut.u_hist.u_ram.mem_q[idx][11] = !dut.u_hist.u_ram.mem_q[idx][11];
      corrupt[idx] = inject_hist;
      inject_hist  = 0;
    end
    // Entries not written since the first slot must not count corrections
    if (inject_unwritten && !m_run && rst_n == 3'b111) begin
      for (int i = 0; i < 16; i++) begin
        dut.u_hist.u_ram.mem_q[i][5] = !dut.u_hist.u_ram.mem_q[i][5];
        corrupt[i] = 1;
      end
      inject_unwritten = 0;
    end
  endtask

  // MAIN LOOP
  initial begin
    rst_n = 3'b000;
    fcmd = '0;
    bx_marker = 1'b0;
    commit_req = '0;
    store_sts = '0;
    pointuse_done = 3'b000;
    tcfg_shadow = TcfgReset;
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

  task automatic wait_state(sl_commit_e s, int limit);
    int guard = 0;
    while (m_state != s && guard < limit) begin
      cycles(1);
      guard++;
    end
    if (m_state != s) fail($sformatf("commit state %s not reached", s.name()));
  endtask

  task automatic send(int x, logic [7:0] code, logic [7:0] flip = 8'h00, int gsample = -1,
                      logic [7:0] glitch = 8'h00);
    plan[x] = '{code: code, flip: flip, glitch_sample: gsample, glitch: glitch};
  endtask

  task automatic request_commit(sl_tcfg_t cfg);
    tcfg_shadow = cfg;
    req_now = 1'b1;
    req_mask = 3'b111;
    cycles(1);
  endtask

  // Resets all copies, releases the copies in late one cycle after the
  // others and requests a commit in the first cycle after the first
  // (after = 0) or the second release (after = 1).
  task automatic reset_request(logic [2:0] late, int after, bit taken);
    string name;
    name = $sformatf("request at release %0d, late copies %b", after, late);
    $display("%s from t=%0d", name, t_now);
    tcfg_shadow = '{latency: 5'd12, align: 4'd4, orbit_len: 12'd90};
    req_mask = 3'b111;
    rst_hold = 3;
    for (int k = 0; k < 3; k++) rst_release[k] = int'(late[k]);
    req_delay = 3 + after;
    cycles(8);
    if (taken != (m_state == CommitCheck)) fail({name, ": taken wrongly"});
    cycles(300);
    if (taken && (m_state != CommitCheck || pending != 3'b111))
      fail({name, ": not held during the initialization"});
    if (!taken && pending != 3'b000) fail({name, ": pending"});
    cycles(init_cycles + check_delay);
    if (taken && m_state != CommitArmed) fail({name, ": not armed after the initialization"});
    if (!taken && m_state != CommitIdle) fail({name, ": dropped request ran"});
  endtask

  // Frames read in x_w - 2 to x_0 - 1 see a reload slot, later frames see
  // only the new set and earlier ones no reload.
  task automatic check_frames(string name, int expect_frames);
    sl_slot_e s1;
    sl_slot_e s2;
    sl_slot_e new_set;
    new_set = m_set_id ? SlotSet1 : SlotSet0;
    if (m_xw < 0 || m_x0 < 0) begin
      fail({name, ": commit did not switch"});
      return;
    end
    for (int r = m_xw - 4; r <= m_x0 + 3; r++) begin
      s1 = seen_slot[ridx(r+1)];
      s2 = seen_slot[ridx(r+2)];
      if (r < m_xw - 2 && (s1 == SlotReload || s2 == SlotReload))
        fail($sformatf("%s: frame %0d before the window sees a reload slot", name, r));
      if (r >= m_xw - 2 && r < m_x0 && s1 != SlotReload && s2 != SlotReload)
        fail($sformatf("%s: frame %0d in the window sees no reload slot", name, r));
      if (r >= m_x0 && (s1 != new_set || s2 != new_set))
        fail($sformatf("%s: frame %0d sees %s %s", name, r, s1.name(), s2.name()));
    end
    if (expect_frames > 0 && m_x0 - m_xw + 2 != expect_frames)
      fail($sformatf("%s: %0d reload frames, expected %0d", name, m_x0 - m_xw + 2, expect_frames));
    $display("%s: x_w %0d, boundary %0d, x_0 %0d, %0d reload frames", name, m_xw, m_bnd_x, m_x0,
             m_x0 - m_xw + 2);
  endtask

  // A commit taken after this orbit's window start waits armed under the
  // active (large) N, with a smaller N in the shadow, and ORBIT_START comes
  // in crossing k, at BX os_bx, before the next orbit's window. By the
  // interface specification the window starts in k + 1 at BX 0, and L, A
  // and N switch at that boundary: crossing k runs armed with the old
  // configuration and k + 1 begins loading with the new one.
  task automatic armed_orbit_error(string name, sl_tcfg_t cfg, int os_bx);
    sl_tcfg_t old_cfg;
    int old_wbx;
    int k;
    int armed_x;
    int guard;
    $display("%s from t=%0d", name, t_now);
    old_cfg = m_tcfg;
    old_wbx = int'(old_cfg.orbit_len) - ReloadWindow + int'(old_cfg.align);
    wait_bx(old_wbx + 1);
    request_commit(cfg);
    wait_state(CommitArmed, 200);
    armed_x = m_x;
    if (m_bx <= old_wbx) fail({name, ": armed before this orbit's window start"});
    wait_bx(os_bx - 1);
    if (m_state != CommitArmed) fail({name, ": not armed before the orbit start"});
    k = m_x + 1;
    send(k, Codes[CmdOs]);
    // The wait ends after more crossings than the new N
    if (k + 1 - armed_x <= int'(cfg.orbit_len)) fail({name, ": armed wait within the new N"});
    guard = 0;
    while (!(m_x == k && m_c == SlotCycles - 1) && guard < 100) begin
      cycles(1);
      guard++;
    end
    // Last cycle of crossing k
    if (bx !== BxW'(os_bx) || commit_state !== CommitArmed || store_cmd.swap !== 3'b000)
      fail($sformatf("%s: crossing k at BX %0d in state %s", name, bx, commit_state.name()));
    for (int c = 0; c < 3; c++) begin
      if (tcfg[c] !== old_cfg) fail($sformatf("%s: tcfg[%0d] %p in crossing k", name, c, tcfg[c]));
    end
    cycles(1);
    // Cycle 0 of crossing k + 1: window start, BX 0 and the new configuration
    if (m_x != k + 1 || m_c != 0) fail({name, ": model not in cycle 0 of k + 1"});
    if (bx !== '0 || commit_state !== CommitLoad || store_cmd.swap !== 3'b111)
      fail($sformatf(
           "%s: crossing k + 1 at BX %0d in state %s, swap %b",
           name,
           bx,
           commit_state.name(),
           store_cmd.swap
           ));
    for (int c = 0; c < 3; c++) begin
      if (tcfg[c] !== cfg) fail($sformatf("%s: tcfg[%0d] %p in crossing k + 1", name, c, tcfg[c]));
    end
    if (m_xw != k + 1 || m_bnd_x != k + 1)
      fail($sformatf("%s: model window %0d, boundary %0d, k %0d", name, m_xw, m_bnd_x, k));
    $display("%s: armed in %0d, ORBIT_START in k = %0d at BX %0d, armed wait %0d crossings", name,
             armed_x, k, os_bx, k + 1 - armed_x);
    wait_state(CommitCopy, 5000);
    crossings(6);
    check_frames(name, 0);
    wait_state(CommitIdle, 2000);
  endtask

  // SCENARIO
  initial begin
    int x_w;
    sl_tcfg_t cfg;

    // Codeword table sanity: minimum distance four
    for (int i = 0; i < 16; i++)
    for (int j = i + 1; j < 16; j++)
    if ($countones(Codes[i] ^ Codes[j]) < 4) fail("codeword table distance");

    // Start-up with markers during reset, a stray marker and a missing one.
    // Markers come in cycles 0, 11, 22 and so on. Reset ends before cycle 8,
    // the stray marker is in cycle 16 and the one in cycle 33 is dropped, so
    // the first pair 11 cycles apart ends in cycle 55.
    rst_hold = 8;
    cycles(10);
    extra_marker_phase = 5;
    cycles(15);
    drop_marker = 1'b1;
    wait_run();
    if (m_first_t != 55) fail($sformatf("first slot in cycle %0d, expected 55", m_first_t));

    // Fast commands: corrected, detected, reserved, glitched samples
    crossings(3);
    send(m_x + 2, Codes[0], 8'h04);
    send(m_x + 3, Codes[CmdLr], 8'h80);
    send(m_x + 4, Codes[0], 8'h41);
    send(m_x + 5, Codes[CmdCr], 8'h00, 1, 8'hFF);
    send(m_x + 6, Codes[9]);
    send(m_x + 7, Codes[12], 8'h10);
    send(m_x + 8, Codes[CmdOs], 8'h06);
    send(m_x + 9, Codes[CmdLr], 8'h00, 0, 8'h2D);
    send(m_x + 10, 8'h5A);
    crossings(14);

    // Phase errors and history upsets while the slot runs
    extra_marker_phase = 3;
    crossings(2);
    extra_marker_phase = 10;
    drop_marker = 1'b1;
    crossings(2);
    inject_hist = 1;
    crossings(20);
    inject_hist = 2;
    crossings(20);
    inject_tmr = 1;
    crossings(2);
    inject_tmr = 2;
    crossings(2);

    // Early ORBIT_START, then COUNTER_RESET
    wait_bx(200);
    send(m_x + 1, Codes[CmdOs]);
    crossings(4);
    send(m_x + 2, Codes[CmdCr]);
    crossings(4);

    // Normal commit: window at N-25+A, switch at the natural boundary
    cfg = '{latency: 5'd13, align: 4'd8, orbit_len: 12'd200};
    request_commit(cfg);
    wait_state(CommitArmed, 200);
    wait_state(CommitLoad, 50000);
    wait_state(CommitCopy, 5000);
    crossings(6);
    check_frames("normal commit", 27);
    if (rec_bx[ridx(m_x0-int'(m_tcfg.align))] != 0) fail("first new frame not BX 0");
    wait_state(CommitIdle, 2000);
    commits_done++;

    // Late ORBIT_START after a natural wrap
    auto_orbit = 1'b0;
    wait_bx(199);
    crossings(3);
    send(m_x + 1, Codes[CmdOs]);
    crossings(3);
    auto_orbit = 1'b1;

    // Early ORBIT_START while armed
    wait_bx(20);
    cfg = '{latency: 5'd12, align: 4'd5, orbit_len: 12'd180};
    request_commit(cfg);
    wait_state(CommitArmed, 200);
    wait_bx(100);
    send(m_x + 1, Codes[CmdOs]);
    wait_state(CommitLoad, 50);
    if (m_bx != 0 || m_bnd_x != m_xw) fail("early orbit start did not open the window");
    wait_state(CommitCopy, 5000);
    crossings(6);
    check_frames("early orbit start while armed", 0);
    wait_state(CommitIdle, 2000);

    // Early ORBIT_START while the loader runs
    wait_bx(10);
    cfg = '{latency: 5'd15, align: 4'd10, orbit_len: 12'd150};
    request_commit(cfg);
    wait_state(CommitLoad, 5000);
    x_w = m_xw;
    send(x_w + 6, Codes[CmdOs]);
    wait_state(CommitCopy, 5000);
    if (m_bnd_x != x_w + 7) fail("switch not at the early orbit start");
    crossings(6);
    check_frames("early orbit start while loading", 0);
    wait_state(CommitIdle, 2000);

    // Late loader with an early copy, and a commit armed after this orbit's
    // window start
    wait_bx(140);
    load_delay = 600;
    copy_delay = 10;
    cfg = '{latency: 5'd16, align: 4'd11, orbit_len: 12'd64};
    request_commit(cfg);
    wait_state(CommitLoad, 5000);
    if (m_bx != 150 - 25 + 10) fail("late commit window BX");
    wait_state(CommitCopy, 5000);
    if (m_x0 <= m_bnd_x + 11) fail("late loader did not delay x_0");
    crossings(6);
    check_frames("late loader", 0);
    wait_state(CommitIdle, 2000);
    load_delay = 256;
    copy_delay = 260;

    // One point-of-use copy raised alone after the copy is done, then the
    // report with one copy missing. Only the second may end the commit.
    copy_delay = 10;
    stray_delay = 14;
    stray_mask = 3'b100;
    point_mask = 3'b011;
    cfg = '{latency: 5'd13, align: 4'd6, orbit_len: 12'd120};
    request_commit(cfg);
    wait_state(CommitCopy, 50000);
    if (!m_copy_seen) fail("copy not done before the point-of-use upset");
    cycles(stray_delay + 2);
    if (pending != 3'b111 || m_state != CommitCopy) fail("one point-of-use copy ended the commit");
    wait_state(CommitIdle, 2000);
    crossings(2);
    check_frames("point-of-use upset", 0);
    copy_delay = 260;
    stray_delay = -1;
    stray_mask = 3'b000;
    point_mask = 3'b111;

    // Check failure
    check_fails = 1'b1;
    cfg = '{latency: 5'd9, align: 4'd2, orbit_len: 12'd100};
    request_commit(cfg);
    wait_state(CommitIdle, 200);
    crossings(2);
    check_fails = 1'b0;

    // A request seen by one copy only
    req_mask = 3'b010;
    req_now = 1'b1;
    cycles(1);
    crossings(2);

    // Load failure, then a good commit
    load_fails = 1'b1;
    request_commit(cfg);
    wait_state(CommitLoad, 2000);
    wait_state(CommitIdle, 500);
    load_fails = 1'b0;
    crossings(4);
    request_commit(cfg);
    wait_state(CommitCopy, 5000);
    crossings(6);
    check_frames("commit after a load failure", 0);
    wait_state(CommitIdle, 2000);

    // Reset during a load, then a commit requested during the SRAM
    // initialization and before the first slot
    cfg = '{latency: 5'd14, align: 4'd3, orbit_len: 12'd70};
    request_commit(cfg);
    wait_state(CommitLoad, 3000);
    crossings(3);
    rst_hold = 3;
    cycles(2);
    marker_on = 1'b0;
    cycles(3);
    cfg = '{latency: 5'd10, align: 4'd4, orbit_len: 12'd64};
    request_commit(cfg);
    cycles(60);
    if (m_state != CommitCheck) fail("commit during the initialization not held");
    wait_state(CommitArmed, init_cycles + check_delay);
    marker_on = 1'b1;
    wait_run();
    wait_state(CommitCopy, 60000);
    crossings(6);
    check_frames("commit across a reset", 0);
    wait_state(CommitIdle, 2000);
    crossings(40);

    // Reset while running, with upsets in entries not written since
    rst_hold = 2;
    cycles(4);
    inject_unwritten = 1'b1;
    wait_run();
    crossings(40);

    // Commits in the first cycle after the first and the second release of
    // the reset copies, with the slot stopped and init_done copies skewed
    marker_on = 1'b0;
    reset_request(3'b110, 0, 1'b0);
    reset_request(3'b011, 0, 1'b0);
    reset_request(3'b010, 0, 1'b1);
    init_skew = '{9, 0, 4};
    reset_request(3'b100, 0, 1'b1);
    reset_request(3'b001, 1, 1'b1);
    init_skew = '{0, 0, 0};
    reset_request(3'b000, 0, 1'b1);

    // Staggered releases while markers run, with a marker in the first
    // cycle after the first release
    marker_on = 1'b1;
    foreach (StaggeredLate[i]) begin
      $display("staggered release, late copies %b, from t=%0d", StaggeredLate[i], t_now);
      for (int k = 0; k < 3; k++) rst_release[k] = int'(StaggeredLate[i][k]);
      rst_hold = (SlotCycles - pll_cyc) % SlotCycles + SlotCycles;
      cycles(SlotCycles + 2);
      wait_run();
      crossings(8);
    end

    // Armed waits under a large N with a smaller N in the shadow. First the
    // longest wait: a commit armed in the window crossing after its cycle 0
    // waits N crossings for the next orbit's window, and loads a set.
    begin
      sl_tcfg_t big;
      int wbx;
      int armed_x;
      big = TcfgReset;
      if (m_tcfg != big) fail("armed waits: active configuration not at reset");
      cfg = '{latency: 5'd12, align: 4'd5, orbit_len: 12'd100};
      wbx = int'(big.orbit_len) - ReloadWindow + int'(big.align);
      check_delay = 2;
      wait_bx(wbx);
      request_commit(cfg);
      wait_state(CommitArmed, 8);
      armed_x = m_x;
      if (m_bx != wbx || m_c == 0) fail("longest armed wait: not armed inside the window crossing");
      check_delay = 40;
      wait_state(CommitLoad, (int'(big.orbit_len) + 1) * SlotCycles);
      if (m_xw != armed_x + int'(big.orbit_len) || m_bx != wbx)
        fail($sformatf("longest armed wait: x_w %0d at BX %0d, armed in %0d", m_xw, m_bx, armed_x));
      wait_state(CommitCopy, 5000);
      crossings(6);
      check_frames("longest armed wait", 0);
      wait_state(CommitIdle, 2000);
      if (!m_loaded || m_tcfg != cfg) fail("longest armed wait: set not loaded");

      // Back to the large N, then an early ORBIT_START near BX 2000
      request_commit(big);
      wait_state(CommitCopy, 5000);
      wait_state(CommitIdle, 2000);
      armed_orbit_error("orbit error while armed for the next orbit", cfg, 2000);

      // Back to the large N, then an ORBIT_START in the crossing before the
      // window's BX, so that the orbit error falls on the window start
      request_commit(big);
      wait_state(CommitCopy, 5000);
      wait_state(CommitIdle, 2000);
      armed_orbit_error("orbit error on the window start",
                        '{latency: 5'd16, align: 4'd11, orbit_len: 12'd64}, wbx - 1);
    end

    if (n_corrected < 3 || n_detected < 3 || n_orbit_err < 3 || n_phase < 2 || n_hist_ecc < 2 ||
        n_link_reset < 2)
      fail($sformatf(
           "cases not reached: corr %0d det %0d oerr %0d phase %0d ecc %0d lr %0d",
           n_corrected,
           n_detected,
           n_orbit_err,
           n_phase,
           n_hist_ecc,
           n_link_reset
           ));
    if (errors == 0) $display("tb_sl_timing: PASS");
    else $display("tb_sl_timing: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #5ms;
    $display("FAIL timeout");
    $display("tb_sl_timing: FAIL");
    $finish;
  end

endmodule
