// Self-checking test of the link aligner against a lane model and a link generator.
`timescale 1ns / 1ps
module tb_sl_align;
  import sl_pkg::*;

  // CONFIGURATION
  // A build for a reduced layout size passes its CFG in SL_TB_CFG.
`ifdef SL_TB_CFG
  localparam sl_cfg_t CFG = `SL_TB_CFG;
`else
  localparam sl_cfg_t CFG = SL_CFG;
`endif
  localparam int Lanes = int'(CFG.num_links);
  localparam int Slot = int'(CFG.slot_cycles);
  localparam int Depth = int'(CFG.hist_depth);
  localparam int Orbit = 64;
  localparam int ExtraPhase = 6;  // cycles from the locked strobe to an extra pulse
  localparam int Copies = 3;
  localparam logic [31:0] Sync = 32'h25C3_1E5B;
  localparam int ShiftLocks = 16;  // locks per rotation in the adversarial run

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [2:0] rst_sync;
  logic rst_vote;

  // Power-on reset, asserted before the first edge
  initial #0.2 rst_n = 1'b0;

  always #1 clk = ~clk;

  sl_rst_gen u_rst_gen (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_no     (rst_sync),
      .rst_vote_no(rst_vote)
  );

  // DUT
  logic [Lanes-1:0][LinkW-1:0] link_data;
  logic [Lanes-1:0] link_valid;
  sl_tick_t [2:0] tick;
  sl_tcfg_t [2:0] tcfg;
  logic [2:0][SeqW-1:0] rd_seq;
  sl_xrec_t rd_xrec;
  logic [2:0][Depth-1:0] sync_hist;
  logic [2:0] link_reset;
  logic [Lanes-1:0] lane_enable;
  logic [Lanes-1:0] lane_realign;
  sl_types #(CFG)::aligned_t aligned;
  sl_lane_status_t [Lanes-1:0] lane_status;
  sl_evt_t evt;

  sl_link_align #(
      .CFG(CFG)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_sync),
      .rst_vote_ni   (rst_vote),
      .link_data_i   (link_data),
      .link_valid_i  (link_valid),
      .tick_i        (tick),
      .tcfg_i        (tcfg),
      .rd_seq_i      (rd_seq),
      .rd_xrec_i     (rd_xrec),
      .sync_hist_i   (sync_hist),
      .link_reset_i  (link_reset),
      .lane_enable_i (lane_enable),
      .lane_realign_i(lane_realign),
      .aligned_o     (aligned),
      .lane_status_o (lane_status),
      .evt_o         (evt)
  );

  // RESULTS
  int errors = 0;
  int words_checked = 0;
  int reads_checked = 0;
  int lock_losses = 0;
  int ecc_events = 0;
  int stamp_events = 0;
  int tmr_events = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) begin
      $display("FAIL t=%0t %s", $time, what);
    end
  endtask

  // LINK GENERATOR
  int lane_rot[Lanes];
  int lane_delay[Lanes];
  int lane_cycle[Lanes];
  int epoch = 0;
  bit sync_dropped[longint];  // lane and sender crossing
  logic [31:0] sent_instead[longint];
  bit strobe_lost[longint];  // lane and crossing of the strobe
  bit strobe_extra[longint];
  int stop_from[Lanes];
  int stop_to[Lanes];

  function automatic longint key(input int lane, input int crossing);
    return (longint'(lane) << 32) | longint'(unsigned'(crossing));
  endfunction

  function automatic logic [31:0] mix(input int a, input int b, input int c);
    logic [31:0] h;
    h = 32'(a) * 32'h9E37_79B1 ^ 32'(b) * 32'h85EB_CA77 ^ 32'(c) * 32'hC2B2_AE3D;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A_2D39;
    h = h ^ (h >> 15);
    return h;
  endfunction

  function automatic bit is_sync(input int s);
    return s >= 0 && s % Orbit == Orbit - 1;
  endfunction

  function automatic logic [31:0] sender_word(input int lane, input int s);
    logic [31:0] word;
    if (s < 0) begin
      return mix(lane, s, epoch + 5000);
    end
    if (sent_instead.exists(key(lane, s))) begin
      return sent_instead[key(lane, s)];
    end
    if (is_sync(s) && !sync_dropped.exists(key(lane, s))) begin
      return Sync;
    end
    word = mix(lane, s, epoch);
    if (word == '0 || word == Sync) begin
      word = 32'h0000_0F0F;
    end
    return word;
  endfunction

  // BENCH TIMEBASE
  longint g_cycle = 0;  // free-running count of the current cycle
  int x_base = 0;
  bit based = 0;
  int start_wait = 30;
  int wait_count = 0;
  logic t_run;
  int t_x;
  int t_cyc;
  int tb_align;
  logic link_reset_true;
  logic [Lanes-1:0] transient_done;
  int transient_phase[Lanes];
  int transient_bit[Lanes];
  logic glitch_on;
  int glitch_copy;
  int glitch_field;
  logic [31:0] glitch_mask;
  logic [31:0] junk_q;

  function automatic logic [31:0] target_word(input int lane, input longint crossing);
    int s;
    if (!based) begin
      return mix(lane, int'(crossing), epoch + 7000);
    end
    s = int'(crossing) - x_base + (lane_cycle[lane] >= 6 ? 1 : 0) - lane_delay[lane];
    return sender_word(lane, s);
  endfunction

  function automatic logic [31:0] link_word(input int lane, input longint crossing);
    logic [63:0] pair;
    pair = {target_word(lane, crossing + 1), target_word(lane, crossing)};
    return 32'(pair >> (32 - lane_rot[lane]));
  endfunction

  always @(posedge clk) begin : bench
    longint next;
    next = g_cycle + 1;
    g_cycle = next;

    if (!rst_n) begin
      t_run <= 1'b0;
      t_x   <= 0;
      t_cyc <= 0;
      wait_count = 0;
      based = 0;
    end else if (!t_run) begin
      wait_count++;
      if (wait_count >= start_wait && next % longint'(Slot) == 0) begin
        x_base = int'(next / longint'(Slot));
        based  = 1;
        t_run <= 1'b1;
        t_x   <= 0;
        t_cyc <= 0;
      end
    end else begin
      t_cyc <= int'(next % longint'(Slot));
      t_x   <= int'(next / longint'(Slot)) - x_base;
    end

    // Links
    for (int l = 0; l < Lanes; l++) begin
      longint q;
      longint xg;
      int phase;
      int block_x;
      logic strobe;
      logic [31:0] word;
      q = next - longint'(lane_cycle[l]);
      xg = q / longint'(Slot);
      phase = int'(q % longint'(Slot));
      block_x = int'(xg) - x_base;
      if (phase == 0) begin
        transient_phase[l] = $urandom_range(1, 5);
        transient_bit[l]   = $urandom_range(0, 31);
      end
      strobe = phase == 0;
      if (based && strobe_lost.exists(key(l, block_x))) strobe = 1'b0;
      if (based && block_x >= stop_from[l] && block_x < stop_to[l]) strobe = 1'b0;
      if (based && phase == ExtraPhase && strobe_extra.exists(key(l, block_x))) strobe = 1'b1;
      word = phase <= 3 ? link_word(l, xg) : $urandom();
      if (phase == transient_phase[l]) begin
        word[transient_bit[l]] = ~word[transient_bit[l]];
      end
      link_valid[l] <= strobe;
      link_data[l]  <= word;
    end

    // One copy of one triplicated input is upset now and then
    glitch_on <= $urandom_range(0, 7) == 0;
    glitch_copy <= $urandom_range(0, Copies - 1);
    glitch_field <= $urandom_range(0, 4);
    glitch_mask <= $urandom() | 32'h1;
    junk_q <= $urandom();
  end

  // TIMING INPUTS
  function automatic logic [Depth-1:0] true_hist(input int x);
    logic [Depth-1:0] h;
    for (int i = 0; i < Depth; i++) h[i] = is_sync(x - i);
    return h;
  endfunction

  function automatic logic orbit_err_of(input int s);
    return s >= 0 && s % 13 == 5;
  endfunction

  function automatic sl_xrec_t record_of(input int s);
    sl_xrec_t r;
    r.bx = s >= 0 ? BxW'(s % Orbit) : '0;
    r.sync = is_sync(s);
    r.orbit_err = orbit_err_of(s);
    return r;
  endfunction

  always_comb begin
    for (int k = 0; k < Copies; k++) begin
      logic hit;
      hit = glitch_on && glitch_copy == k;
      tick[k].cyc = CycleW'(t_cyc) ^ (hit && glitch_field == 0 ? glitch_mask[3:0] : '0);
      tick[k].seq = SeqW'(t_x) ^ (hit && glitch_field == 0 ? glitch_mask[11:4] : '0);
      tick[k].run = t_run ^ (hit && glitch_field == 0 && glitch_mask[12]);
      tcfg[k].align = AlignW'(tb_align) ^ (hit && glitch_field == 1 ? glitch_mask[3:0] : '0);
      tcfg[k].latency = junk_q[4:0];
      tcfg[k].orbit_len = junk_q[16:5];
      rd_seq[k] = SeqW'(t_x - tb_align) ^ (hit && glitch_field == 2 ? glitch_mask[7:0] : '0);
      sync_hist[k] = (t_run ? true_hist(t_x) : '0) ^
          (hit && glitch_field == 3 ? glitch_mask[15:0] : '0);
      link_reset[k] = link_reset_true ^ (hit && glitch_field == 4);
    end
    rd_xrec = t_cyc >= 2 ? record_of(t_x - tb_align) : sl_xrec_t'(junk_q);
  end

  // LANE MODEL
  typedef struct {
    bit leaving;  // dropping after the strobes of the last crossing
    bit locked;
    bit candidate;
    bit refused;
    bit sync_miss;
    bit strobe_miss;
    bit off_cycle;  // strobe missing or off cycle so far in this crossing
    int rot;
    int delay;
    int cycle;
    int lock_s;  // sender crossing of the locking SYNC
  } lane_model_t;

  lane_model_t ms[Lanes];
  logic [31:0] m_word[Lanes];  // last captured voted word
  logic [2:0][31:0] m_data[Lanes];  // link data of the last three cycles
  logic [3:0] m_strobe[Lanes];  // strobes of the last four cycles
  bit m_pend[Lanes];
  logic [63:0] m_pend_window[Lanes];
  bit mb_written[Lanes][Depth];
  bit mb_valid[Lanes][Depth];
  int mb_stamp[Lanes][Depth];
  logic [31:0] mb_word[Lanes][Depth];
  int mb_flips[Lanes][Depth];
  bit loss_prev = 0;
  bit tmr_flag = 0;
  bit tmr_prev = 0;
  bit exp_valid = 0;
  int exp_x;
  logic [31:0] exp_word[Lanes];
  bit exp_down;
  bit exp_err;
  bit exp_corr;
  int exp_s;

  function automatic int cycle_before(input int cycle, input int lag);
    return (cycle - lag + Slot) % Slot;
  endfunction

  function automatic int lowest_sync(input logic [Depth-1:0] h);
    for (int i = 0; i < Depth; i++) if (h[i]) return i;
    return -1;
  endfunction

  task automatic model_reset();
    for (int l = 0; l < Lanes; l++) begin
      ms[l] = '{default: 0};
      m_pend[l] = 0;
    end
    loss_prev = 0;
    exp_valid = 0;
  endtask

  always @(posedge clk) begin : model
    if (rst_sync != 3'b111) begin
      model_reset();
    end else begin
      bit loss_now;
      int capture_cycle;
      int eval_cycle;
      logic [Depth-1:0] hist;
      sl_evt_t exp_evt;
      sl_ctx_t exp_ctx;

      // Status and events of the cycle that ends now
      for (int l = 0; l < Lanes; l++) begin
        if (lane_status[l].locked !== (ms[l].locked && !ms[l].leaving)
            || lane_status[l].refused !== ms[l].refused
            || int'(lane_status[l].delay) != ms[l].delay
            || int'(lane_status[l].rotation) != ms[l].rot
            || int'(lane_status[l].strobe_cycle) != ms[l].cycle) begin
          fail($sformatf(
               "lane %0d status %p, model locked %0d refused %0d D %0d rot %0d cycle %0d",
               l,
               lane_status[l],
               ms[l].locked,
               ms[l].refused,
               ms[l].delay,
               ms[l].rot,
               ms[l].cycle
               ));
        end
      end

      exp_evt = '0;
      exp_evt[EvLockLoss] = loss_prev;
      exp_evt[EvTmrAlign] = tmr_prev;
      if (t_run && t_cyc == 3 && exp_valid && exp_x == t_x) begin
        exp_evt[EvAlignEcc] = exp_corr;
        exp_evt[EvStampMismatch] = exp_err;
        reads_checked++;
        for (int l = 0; l < Lanes; l++) begin
          if (aligned.word[l] !== exp_word[l]) begin
            fail($sformatf(
                 "x %0d s %0d lane %0d word %h expected %h",
                 t_x,
                 exp_s,
                 l,
                 aligned.word[l],
                 exp_word[l]
                 ));
          end else if (exp_word[l] != '0) begin
            words_checked++;
          end
        end
        exp_ctx = '0;
        exp_ctx.tag = record_of(exp_s).bx;
        exp_ctx.sync = record_of(exp_s).sync;
        exp_ctx.orbit_err = record_of(exp_s).orbit_err;
        exp_ctx.lane_down = exp_down;
        exp_ctx.lane_err = exp_err;
        if (aligned.ctx !== exp_ctx) begin
          fail($sformatf(
               "x %0d s %0d ctx %p down %0d err %0d", t_x, exp_s, aligned.ctx, exp_down, exp_err));
        end
      end
      if (evt !== exp_evt) begin
        fail($sformatf("x %0d cycle %0d events %b expected %b", t_x, t_cyc, evt, exp_evt));
      end
      lock_losses += int'(evt[EvLockLoss]);
      ecc_events += int'(evt[EvAlignEcc]);
      stamp_events += int'(evt[EvStampMismatch]);
      tmr_events += int'(evt[EvTmrAlign]);
      tmr_prev = tmr_flag;

      // Lane steps, all from the state at the start of the cycle
      loss_now = 0;
      capture_cycle = cycle_before(t_cyc, 4);
      eval_cycle = cycle_before(t_cyc, 5);
      hist = t_run ? true_hist(t_x) : '0;
      if (t_run && t_cyc == 0) begin
        exp_valid = 1;
        exp_x = t_x;
        exp_s = t_x - tb_align;
        exp_down = 0;
        exp_err = 0;
        exp_corr = 0;
      end

      for (int l = 0; l < Lanes; l++) begin
        lane_model_t st;
        lane_model_t nx;
        bit strobe;
        bit capture;
        logic [31:0] vote;
        logic [63:0] window;
        bit hit;
        int hit_rot;
        bit sighting;
        int sight_d;
        bit drop;
        bit lane_loss;
        st = ms[l];
        nx = st;
        strobe = m_strobe[l][3];
        sighting = 0;
        lane_loss = 0;

        // Read in cycle 0
        if (t_run && t_cyc == 0) begin
          bit usable;
          int addr;
          usable = lane_enable[l] && st.locked && !st.leaving && tb_align > st.delay
              && exp_s > st.lock_s;
          addr = exp_s & (Depth - 1);
          exp_word[l] = '0;
          if (lane_enable[l] && !usable) exp_down = 1;
          if (usable) begin
            if (!mb_written[l][addr]) begin
              fail($sformatf("model reads lane %0d entry %0d never written", l, addr));
            end else if (mb_valid[l][addr] && mb_stamp[l][addr] == ((exp_s & 255) >> 4)
                         && mb_flips[l][addr] < 2) begin
              exp_word[l] = sender_word(l, exp_s);
              if (mb_word[l][addr] !== exp_word[l]) begin
                fail($sformatf(
                     "model buffer lane %0d s %0d holds %h, sender sent %h",
                     l,
                     exp_s,
                     mb_word[l][addr],
                     exp_word[l]
                     ));
              end
              if (mb_flips[l][addr] == 1) exp_corr = 1;
            end else begin
              exp_err = 1;
            end
          end
        end

        // Capture at four cycles after the strobe cycle
        capture = t_run && lane_enable[l] && (st.locked ? capture_cycle == st.cycle : strobe);
        vote = (m_data[l][0] & m_data[l][1]) | (m_data[l][1] & m_data[l][2])
             | (m_data[l][0] & m_data[l][2]);
        window = {vote, m_word[l]};

        // Evaluate the capture of the cycle before
        if (t_run && m_pend[l]) begin
          hit = 0;
          hit_rot = 0;
          for (int r = 31; r >= 0; r--) begin
            if (m_pend_window[l][r+:32] == Sync) begin
              hit = 1;
              hit_rot = r;
            end
          end
          if (st.locked) begin
            if (eval_cycle == st.cycle) begin
              int sender;
              int addr;
              logic [31:0] rotated;
              rotated = m_pend_window[l][st.rot+:32];
              sender = (t_x - st.delay) & 255;
              addr = sender & (Depth - 1);
              mb_written[l][addr] = 1;
              mb_valid[l][addr] = 1;
              mb_stamp[l][addr] = sender >> 4;
              mb_word[l][addr] = rotated;
              mb_flips[l][addr] = 0;
              if (hist[st.delay]) begin
                if (rotated == Sync) begin
                  nx.sync_miss = 0;
                end else if (st.sync_miss) begin
                  nx.locked = 0;
                  lane_loss = !st.leaving;
                end else begin
                  nx.sync_miss = 1;
                end
              end
            end
          end else begin
            sight_d  = lowest_sync(hist);
            sighting = hit && sight_d >= 0;
            if (sighting) begin
              if (st.candidate && st.rot == hit_rot && st.delay == sight_d
                  && st.cycle == eval_cycle) begin
                if (sight_d < tb_align) begin
                  nx = '{default: 0};
                  nx.leaving = st.leaving;
                  nx.locked = 1;
                  nx.rot = hit_rot;
                  nx.delay = sight_d;
                  nx.cycle = eval_cycle;
                  nx.lock_s = t_x - sight_d;
                end else begin
                  nx.refused = 1;
                end
              end else begin
                nx.candidate = 1;
                nx.rot = hit_rot;
                nx.delay = sight_d;
                nx.cycle = eval_cycle;
              end
            end
          end
        end

        // A candidate whose SYNC crossing passes without SYNC is cleared
        if (t_run && !st.locked && st.candidate && !sighting && eval_cycle == st.cycle
            && hist[st.delay]) begin
          nx.candidate = 0;
        end

        // Strobe faults are judged at the pin, per crossing of the strobe
        if (t_run && st.locked) begin
          bit fault;
          fault = st.off_cycle || (t_cyc == st.cycle ? !link_valid[l] : link_valid[l]);
          if (t_cyc == Slot - 1) begin
            nx.off_cycle = 0;
            if (fault && st.strobe_miss) begin
              nx.leaving = 1;
              lane_loss  = !st.leaving;
            end
            nx.strobe_miss = fault;
          end else begin
            nx.off_cycle = fault;
          end
        end

        // A leaving lane drops once the strobes of its last crossing are handled
        drop = 0;
        if (t_run && st.leaving && eval_cycle == Slot - 1) begin
          nx.locked = 0;
          drop = 1;
        end
        if (st.locked && tb_align <= st.delay) begin
          nx.locked = 0;
          nx.refused = 1;
          drop = 1;
        end
        if (link_reset_true) begin
          nx.leaving = 1;
          nx.refused = 0;
        end
        if (lane_realign[l] || !lane_enable[l]) begin
          nx.locked = 0;
          nx.refused = 0;
          drop = 1;
          lane_loss = 0;
        end
        loss_now |= lane_loss;
        if (!nx.locked && st.locked) begin
          nx.candidate   = 0;
          nx.sync_miss   = 0;
          nx.strobe_miss = 0;
          nx.off_cycle   = 0;
          nx.leaving     = 0;
        end
        if (drop) begin
          nx.candidate = 0;
          nx.leaving   = 0;
        end

        ms[l] = nx;
        m_pend[l] = capture;
        if (capture) begin
          m_pend_window[l] = window;
          m_word[l] = vote;
        end
      end
      loss_prev = loss_now;
    end

    for (int l = 0; l < Lanes; l++) begin
      m_data[l]   = {m_data[l][1:0], link_data[l]};
      m_strobe[l] = {m_strobe[l][2:0], link_valid[l]};
    end
  end

  // SCENARIO
  task automatic wait_at(input int x, input int cycle);
    do @(negedge clk); while (!(t_run && t_x == x && t_cyc == cycle));
  endtask

  task automatic expect_lock(input int l, input bit locked, input bit refused, input string when);
    if (lane_status[l].locked !== locked || lane_status[l].refused !== refused) begin
      fail($sformatf(
           "%s: lane %0d locked %0d refused %0d, expected %0d %0d",
           when,
           l,
           lane_status[l].locked,
           lane_status[l].refused,
           locked,
           refused
           ));
    end
    if (locked && (int'(lane_status[l].delay) != lane_delay[l]
        || int'(lane_status[l].rotation) != lane_rot[l]
        || int'(lane_status[l].strobe_cycle) != lane_cycle[l])) begin
      fail($sformatf(
           "%s: lane %0d locked at D %0d rot %0d cycle %0d, sender uses %0d %0d %0d",
           when,
           l,
           lane_status[l].delay,
           lane_status[l].rotation,
           lane_status[l].strobe_cycle,
           lane_delay[l],
           lane_rot[l],
           lane_cycle[l]
           ));
    end
  endtask

  task automatic expect_all(input string when);
    for (int l = 0; l < Lanes; l++) begin
      expect_lock(l, lane_delay[l] < tb_align, lane_delay[l] >= tb_align, when);
    end
  endtask

  task automatic expect_count(input string name, input int seen, input int expected);
    if (seen != expected) begin
      fail($sformatf("%s events %0d, expected %0d", name, seen, expected));
    end
  endtask

  // Neighbours of SYNC whose k bits next to it are those of a copy of SYNC
  // shifted by k. Their other bits are inverted, because carrying on the copy
  // would put 31 bits of SYNC inside one data word.
  function automatic logic [31:0] word_before(input int k);
    logic [31:0] rotated;
    logic [31:0] border;
    rotated = (Sync >> k) | (Sync << (32 - k));
    border  = ~(32'hFFFF_FFFF >> k);
    return (rotated & border) | (~rotated & ~border);
  endfunction

  function automatic logic [31:0] word_after(input int k);
    logic [31:0] rotated;
    logic [31:0] border;
    rotated = (Sync << k) | (Sync >> (32 - k));
    border  = ~(32'hFFFF_FFFF << k);
    return (rotated & border) | (~rotated & ~border);
  endfunction

  // The data words on either side of a SYNC crossing hold no SYNC of their
  // own. Copies that overlap the real SYNC are left to the lane to reject.
  function automatic bit lone_sync(input int l, input int s);
    logic [159:0] stream;
    for (int i = 0; i < 5; i++) stream[32*i+:32] = sender_word(l, s - 2 + i);
    for (int offset = 0; offset <= 32; offset++) begin
      if (stream[offset+:32] == Sync || stream[offset+96+:32] == Sync) return 0;
    end
    return stream[64+:32] == Sync;
  endfunction

  // Rotation of lane l in lock i of the adversarial run
  function automatic int shift_rotation(input int l, input int i);
    return l + Lanes * (i / ShiftLocks);
  endfunction

  function automatic int shift_locks(input int l);
    int n;
    n = 0;
    while (shift_rotation(l, n) < 32) n += ShiftLocks;
    return n;
  endfunction

  // Buffer flips go through one block per lane, so a missing lane is never named.
  int flip_lane = -1;
  int flip_addr;
  logic [u_dut.g_lane[0].u_lane.CodeW-1:0] flip_mask;
  event flip_ev;

  for (genvar l = 0; l < Lanes; l++) begin : g_flip
    always @(flip_ev) begin
      if (flip_lane == l) begin
        u_dut.g_lane[l].u_lane.u_buf.mem_q[flip_addr] =
            u_dut.g_lane[l].u_lane.u_buf.mem_q[flip_addr] ^ flip_mask;
      end
    end
  end

  task automatic flip_entry(input int l, input int bits);
    int s;
    int addr;
    int first;
    int second;
    logic [u_dut.g_lane[0].u_lane.CodeW-1:0] mask;
    s = t_x - tb_align;
    addr = s & (Depth - 1);
    first = $urandom_range(0, $bits(mask) - 1);
    do second = $urandom_range(0, $bits(mask) - 1); while (second == first);
    mask = '0;
    mask[first] = 1'b1;
    if (bits == 2) mask[second] = 1'b1;
    flip_lane = l;
    flip_addr = addr;
    flip_mask = mask;
    ->flip_ev;
    mb_flips[l][addr] += bits;
  endtask

  // Lane of role l, folded onto the lanes there are
  function automatic int lane(input int l);
    return l % Lanes;
  endfunction

  initial begin : scenario
    int base;
    void'($urandom(20240611));
    for (int l = 0; l < Lanes; l++) begin
      lane_cycle[l] = (3 + 5 * l) % Slot;
      lane_rot[l] = $urandom_range(0, 31);
      lane_delay[l] = $urandom_range(1, 13);
      stop_from[l] = 0;
      stop_to[l] = 0;
      transient_phase[l] = 0;
      transient_bit[l] = 0;
    end
    lane_rot[lane(0)] = 0;
    lane_rot[lane(1)] = 31;
    lane_delay[lane(2)] = 1;
    lane_delay[lane(3)] = 11;
    lane_delay[lane(10)] = 14;
    lane_delay[lane(11)] = 15;
    tb_align = 15;
    lane_enable = '1;
    lane_realign = '0;
    link_reset_true = 1'b0;
    t_run = 1'b0;
    t_x = 0;
    t_cyc = 0;
    glitch_on = 1'b0;
    glitch_copy = 0;
    glitch_field = 0;
    glitch_mask = '0;
    junk_q = '0;
    link_valid = '0;
    link_data = '0;
    for (int l = 0; l < Lanes; l++) begin
      for (int a = 0; a < Depth; a++) begin
        mb_written[l][a] = 0;
        mb_flips[l][a]   = 0;
      end
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Lock on two SYNC crossings, lane 11 is refused
    wait_at(3 * Orbit, 5);
    expect_all("first lock");

    // One lost and one extra strobe are tolerated
    base = 3 * Orbit;
    wait_at(base + 2, 0);
    strobe_lost[key(lane(1), base+10)]  = 1;
    strobe_extra[key(lane(2), base+20)] = 1;
    strobe_extra[key(lane(3), base+21)] = 1;
    strobe_lost[key(lane(3), base+25)]  = 1;
    wait_at(base + 40, 0);
    expect_all("single strobe faults");
    expect_count("lock loss", lock_losses, 0);

    // SYNC missing once on lane 4, twice on lane 5, then once more while lane 5 searches
    sync_dropped[key(lane(4), 4*Orbit+Orbit-1)] = 1;
    sync_dropped[key(lane(5), 4*Orbit+Orbit-1)] = 1;
    sync_dropped[key(lane(5), 5*Orbit+Orbit-1)] = 1;
    sync_dropped[key(lane(5), 7*Orbit+Orbit-1)] = 1;
    wait_at(6 * Orbit + 20, 0);
    expect_lock(lane(4), 1, 0, "one SYNC missing");
    expect_lock(lane(5), 0, 0, "two SYNC missing");
    expect_count("lock loss", lock_losses, 1);
    wait_at(8 * Orbit + 15, 0);
    for (int l = 0; l < Lanes; l++) begin
      if (l != lane(5))
        expect_lock(l, lane_delay[l] < tb_align, lane_delay[l] >= tb_align, "SYNC loss");
    end
    expect_lock(lane(5), 0, 0, "candidate expired");

    // Strobe stops on lane 6
    base = 8 * Orbit;
    stop_from[lane(6)] = base + 10;
    stop_to[lane(6)] = base + 40;
    wait_at(base + 20, 0);
    expect_lock(lane(6), 0, 0, "strobe stopped");
    expect_count("lock loss", lock_losses, 2);

    // Buffer upsets and a triplicated-register upset
    base = 10 * Orbit;
    wait_at(base + 15, 0);
    expect_all("relock after strobe loss");
    flip_entry(lane(9), 1);
    wait_at(base + 17, 0);
    flip_entry(lane(10), 2);
    wait_at(base + 19, 4);
    u_dut.g_lane[0].u_lane.u_lock.u_state.g_copy[1].copy_q[0] =
        ~u_dut.g_lane[0].u_lane.u_lock.u_state.g_copy[1].copy_q[0];
    u_dut.g_lane[4%Lanes].u_lane.u_lock.u_state.g_copy[2].copy_q[27] =
        ~u_dut.g_lane[4%Lanes].u_lane.u_lock.u_state.g_copy[2].copy_q[27];
    tmr_flag = 1;
    @(negedge clk);
    tmr_flag = 0;
    wait_at(base + 40, 0);
    expect_count("ECC correction", ecc_events, 1);
    expect_count("stamp mismatch", stamp_events, 1);
    expect_count("TMR mismatch", tmr_events, 1);
    expect_all("after upsets");

    // LINK_RESET drops every lane without counting. While the lanes search,
    // lane 1 (rotation 31) gets {SYNC[30:0], 1} just before SYNC, which must
    // not move its lock, and lane 0 sends SYNC far from any SYNC crossing.
    base = 11 * Orbit;
    sent_instead[key(lane(1), base+Orbit-2)] = {Sync[30:0], 1'b1};
    sent_instead[key(lane(0), base+40)] = Sync;
    wait_at(base + 30, 0);
    link_reset_true = 1'b1;
    @(negedge clk);
    link_reset_true = 1'b0;
    for (int l = 0; l < Lanes; l++) expect_lock(l, 0, 0, "link reset");
    wait_at(13 * Orbit + 20, 0);
    expect_lock(lane(1), 1, 0, "word before SYNC shaped like SYNC");
    wait_at(14 * Orbit + 15, 0);
    expect_all("relock after link reset");
    expect_count("lock loss", lock_losses, 2);

    // Realign lane 7 onto a retrained link
    base = 15 * Orbit;
    wait_at(base + 3, 5);
    lane_realign[lane(7)] = 1'b1;
    lane_rot[lane(7)] = (lane_rot[lane(7)] + 13) % 32;
    lane_delay[lane(7)] = lane_delay[lane(7)] % 13 + 1;
    lane_cycle[lane(7)] = (lane_cycle[lane(7)] + 4) % Slot;
    @(negedge clk);
    lane_realign[lane(7)] = 1'b0;
    expect_lock(lane(7), 0, 0, "realign");
    wait_at(17 * Orbit + 20, 0);
    expect_all("relock after realign");

    // Disable lane 8 for half an orbit
    base = 18 * Orbit;
    wait_at(base + 2, 0);
    lane_enable[lane(8)] = 1'b0;
    wait_at(base + 40, 7);
    expect_lock(lane(8), 0, 0, "disabled");
    lane_enable[lane(8)] = 1'b1;
    wait_at(20 * Orbit + 20, 0);
    expect_all("relock after enable");

    // A falls to 6, then rises to 14
    wait_at(21 * Orbit, 0);
    tb_align = 6;
    @(negedge clk);
    expect_all("A lowered");
    wait_at(23 * Orbit, 0);
    expect_all("A lowered, next orbit");
    tb_align = 14;
    wait_at(25 * Orbit + 20, 0);
    expect_all("A raised");
    expect_count("lock loss", lock_losses, 2);

    // Reset under traffic
    wait_at(26 * Orbit + 30, 7);
    rst_n = 1'b0;
    epoch++;
    start_wait = 47;
    repeat (3) @(negedge clk);
    tb_align = 8;
    rst_n = 1'b1;
    wait_at(3 * Orbit, 5);
    expect_all("lock after reset");
    wait_at(4 * Orbit, 0);

    // SYNC between adversarial words, at every rotation. Each lock takes two
    // orbits. Its first SYNC has the neighbours of shift k on both sides and
    // its second those of k + 1, with k running through 1 to 31 per rotation
    // (shift 32 leaves random neighbours). The lanes realign between locks.
    sync_dropped.delete();
    sent_instead.delete();
    strobe_lost.delete();
    strobe_extra.delete();
    for (int l = 0; l < Lanes; l++) stop_to[l] = 0;
    tb_align = 15;
    base = 5;
    for (int l = 0; l < Lanes; l++) begin
      for (int i = 0; i < shift_locks(l); i++) begin
        for (int j = 0; j < 2; j++) begin
          int k;
          int s;
          k = 2 * (i % ShiftLocks) + j + 1;
          s = (base + 2 * i + j) * Orbit + Orbit - 1;
          if (k < 32) begin
            sent_instead[key(l, s-1)] = word_before(k);
            sent_instead[key(l, s+1)] = word_after(k);
          end
          if (!lone_sync(l, s))
            fail($sformatf("lane %0d shift %0d: data words contain SYNC", l, k));
        end
      end
    end
    for (int i = 0; i < shift_locks(0); i++) begin
      wait_at((base + 2 * i) * Orbit + Orbit / 2, 0);
      if (i > 0) begin
        for (int l = 0; l < Lanes; l++) begin
          if (i <= shift_locks(l)) expect_lock(l, 1, 0, $sformatf("adversarial lock %0d", i - 1));
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        if (i < shift_locks(l)) begin
          lane_realign[l] = 1'b1;
          lane_rot[l] = shift_rotation(l, i);
          lane_delay[l] = 1 + (l + 5 * i) % 14;
        end
      end
      @(negedge clk);
      lane_realign = '0;
    end
    wait_at((base + 2 * shift_locks(0)) * Orbit + Orbit / 2, 0);
    for (int l = 0; l < Lanes; l++) begin
      if (shift_locks(l) == shift_locks(0)) expect_lock(l, 1, 0, "last adversarial lock");
    end

    // RESULT
    if (reads_checked < 1500 || words_checked < 12000) begin
      fail($sformatf("too little checked: %0d reads, %0d words", reads_checked, words_checked));
    end
    expect_count("lock loss", lock_losses, 2);
    $display("tb_sl_align: %0d reads, %0d words checked", reads_checked, words_checked);
    if (errors == 0) begin
      $display("tb_sl_align: PASS");
    end else begin
      $display("tb_sl_align: FAIL");
    end
    $finish;
  end

  initial begin : watchdog
    #500000;
    fail("timeout");
    $display("tb_sl_align: FAIL");
    $finish;
  end

endmodule
