// Self-checking test of the readout against an event model written from the specification.
`timescale 1ns / 1ps
module tb_sl_px_readout;
  import sl_px_pkg::*;

  // CONSTANTS
  localparam int SlotCycles = 8;
  localparam int Links = 4;
  localparam int Words = 512;
  localparam int QueueDepth = 32;
  localparam longint Exempt = 64'h7fff_ffff_ffff;  // capture crossing of an entry the idle rule skips
  localparam logic [31:0] Idle = 32'h2AAA_AAAA;

  // DUT
  logic clk = 1'b0;
  logic [2:0] rst_n;
  logic rst_vote_n;
  sl_px_tick_t [2:0] tick;
  sl_px_rcfg_t [2:0] rcfg;
  sl_px_cmd_t [2:0] cmd;
  sl_px_event_t head;
  logic [2:0] head_valid;
  logic [2:0] pop;
  logic [2:0][1:0] retire;
  sl_px_mem_rd_req_t rd_req;
  sl_px_mem_rd_rsp_t rd_rsp;
  logic [Links-1:0][31:0] out_data;
  logic out_strobe;
  sl_px_evt_t evt;

  always #1.5625 clk = ~clk;

  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);

  sl_px_readout dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_vote_ni (rst_vote_n),
      .tick_i      (tick),
      .rcfg_i      (rcfg),
      .cmd_i       (cmd),
      .head_i      (head),
      .head_valid_i(head_valid),
      .pop_o       (pop),
      .retire_o    (retire),
      .mem_rd_req_o(rd_req),
      .mem_rd_rsp_i(rd_rsp),
      .out_data_o  (out_data),
      .out_strobe_o(out_strobe),
      .evt_o       (evt)
  );

  // MODEL TYPES
  class exp_event;
    logic [31:0] header;
    logic [31:0] hits[$];
    bit good[$];  // requested records in order, 0 for a double error
    logic [31:0] trailer;
  endclass

  class exp_entry;
    int id;
    longint cap;  // capture crossing, for the idle rule
    longint visible;  // first cycle the entry may be presented
    bit skip;
    bit presented;
    bit cut;  // a RESYNC came while the entry was the head
    bit cut_pop;
    bit quiet;  // captured with the queue and the output FIFO empty
    sl_px_event_t ev;
    exp_event events[$];
  endclass

  // STATE
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint xing = 0;  // absolute crossing of the cycle being driven
  int cyc_now = 0;
  bit running = 1'b0;
  logic [8:0] seq_now = '0;
  logic [9:0] limit = 10'd1023;

  sl_px_hit_t mem[NumGroups][Words];
  bit mem_bad[NumGroups][Words];
  logic [9:0] wp[NumGroups];  // next record address of each group, with the wrap bit
  logic [9:0] last_start[NumGroups];
  int next_id = 0;
  logic [15:0] next_number = '0;

  exp_entry tq[$];  // entries not yet popped, as the trigger unit holds them
  exp_entry chk[$];  // entries whose words are still expected on the links
  longint last_pop = -10;
  bit present_hold = 1'b0;  // random phases delay the head

  // Checker state
  int ev_idx = 0;
  int pos = 0;  // 0: header expected
  int nhits = 0;
  logic [7:0] crc_run = '0;
  // IDLE words not yet resolved, and dropped records that may excuse one
  typedef struct {
    longint x;
    int first_id;  // oldest entry with words left
  } idle_t;
  typedef struct {
    longint last_x;
    int id;
  } excuse_t;
  idle_t idle_x[$];
  excuse_t allowance[$];
  bit strict_idle = 1'b0;

  // Responder pipeline
  typedef struct {
    longint due;
    int group;
    int addr;
  } pend_t;
  pend_t pend[$];

  // Statistics
  int n_events = 0;
  int n_trailers_seen = 0;
  int n_evt_event = 0;
  int n_skip_events = 0;
  int n_truncated = 0;
  int n_mem_error = 0;
  int n_resync_trailers = 0;
  int n_cut_silent = 0;
  int n_tmr_evt = 0;
  int n_glitches = 0;
  int n_flips = 0;
  int n_single_evt = 0;
  int n_idle_checked = 0;
  int n_rule_strobes = 0;
  int n_quiet = 0;
  int n_idle_allowed = 0;
  int n_resets = 0;
  int n_resyncs = 0;

  // PHASE CONTROL
  int p_entry = 30;  // percent of crossings that capture an entry
  int burst = 0;  // entries still to make back to back
  int p_skip = 10;
  int p_bad = 0;  // per mille of records with a double error
  int max_recs = 4;
  int p_big = 0;
  bit random_phase = 1'b0;
  bit make_entries = 1'b1;
  bit glitches = 1'b0;

  function automatic void error(input string msg);
    errors++;
    if (errors < 20) $display("%t ERROR %s", $time, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  // CRC-8, bit-serial from the specification
  function automatic logic [7:0] crc_word(input logic [7:0] crc_in, input logic [31:0] word);
    logic [7:0] crc;
    logic feedback;
    crc = crc_in;
    for (int i = 31; i >= 0; i--) begin
      feedback = crc[7] ^ word[i];
      crc = {crc[6:0], 1'b0};
      if (feedback) crc = crc ^ 8'h1D;
    end
    return crc;
  endfunction

  function automatic logic [7:0] crc_bytes(input string text);
    logic [7:0] crc;
    logic feedback;
    crc = '0;
    for (int c = 0; c < text.len(); c++) begin
      for (int i = 7; i >= 0; i--) begin
        feedback = crc[7] ^ text[c][i];
        crc = {crc[6:0], 1'b0};
        if (feedback) crc = crc ^ 8'h1D;
      end
    end
    return crc;
  endfunction

  function automatic int rnd(input int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  function automatic logic [31:0] make_header(input logic [15:0] number, input logic [11:0] bx);
    return {2'b01, 2'b00, number, bx};
  endfunction

  function automatic logic [31:0] make_trailer(input int hits, input logic [5:0] flags,
                                               input logic [7:0] crc);
    return {2'b11, 10'(hits), flags, 6'b0, crc};
  endfunction

  // ENTRY MODEL
  // Expected words follow the event format: header, one hit word per good
  // record among the first SIZE_LIMIT records of groups 0 to 7, trailer.
  function automatic void expect_events(exp_entry e);
    exp_event x;
    logic [7:0] crc;
    int requested;
    int total;
    bit any_bad;
    logic [9:0] a;
    sl_px_hit_t h;
    if (e.skip) begin
      for (int i = 0; i < int'(e.ev.count); i++) begin
        x = new();
        x.header = make_header(e.ev.number + 16'(i), 12'hFFF);
        crc = crc_word(8'h00, x.header);
        x.trailer = make_trailer(0, 6'b100000, crc);
        e.events.push_back(x);
      end
      return;
    end
    x = new();
    x.header = make_header(e.ev.number, e.ev.bx);
    crc = crc_word(8'h00, x.header);
    requested = 0;
    total = 0;
    any_bad = 1'b0;
    for (int g = 0; g < NumGroups; g++) begin
      a = e.ev.start[g];
      while (a != e.ev.stop[g]) begin
        total++;
        if (requested < int'(limit)) begin
          requested++;
          h = mem[g][a[8:0]];
          if (mem_bad[g][a[8:0]]) begin
            any_bad = 1'b1;
            x.good.push_back(1'b0);
          end else begin
            x.good.push_back(1'b1);
            x.hits.push_back({2'b10, 3'(g), h.column, h.row, h.tot, 2'(h.ts - e.ev.crossing), 9'b0
                             });
            crc = crc_word(crc, x.hits[$]);
          end
        end
        a = a + 1'b1;
      end
    end
    x.trailer = make_trailer(
        x.hits.size(),
        {
          1'b0, total > requested, e.ev.hits_lost, e.ev.mem_error || any_bad, e.ev.no_data, 1'b0
        },
        crc
    );
    e.events.push_back(x);
  endfunction

  function automatic logic [9:0] free_point(input int g);
    if (tq.size() == 0) return wp[g];
    return tq[0].ev.start[g];
  endfunction

  // A new entry captured in the crossing being driven, written in its last cycle
  function automatic void make_entry();
    exp_entry e;
    int n;
    logic [8:0] t;
    bit big;
    e = new();
    e.id = next_id++;
    e.cap = random_phase ? Exempt : xing;
    e.visible = cycle + (SlotCycles - 1 - cyc_now) + 3;
    e.quiet = !random_phase && tq.size() == 0 && chk.size() == 0;
    e.ev = '0;
    big = rnd(100) < p_big;
    if (rnd(100) < p_skip) begin
      e.skip = 1'b1;
      e.ev.skip = 1'b1;
      e.ev.number = next_number;
      e.ev.count = 16'((rnd(100) < 5) ? 1 + rnd(120) : 1 + rnd(5));
      e.ev.bx = 12'hFFF;
      next_number = next_number + e.ev.count;
      for (int g = 0; g < NumGroups; g++) begin
        e.ev.start[g] = wp[g];
        e.ev.stop[g]  = wp[g];
      end
    end else begin
      t = 9'($urandom);
      e.ev.number = next_number;
      next_number = next_number + 1'b1;
      e.ev.bx = 12'(rnd(4095));
      e.ev.crossing = t;
      e.ev.no_data = rnd(100) < 5;
      e.ev.hits_lost = rnd(100) < 5;
      e.ev.mem_error = rnd(100) < 3;
      for (int g = 0; g < NumGroups; g++) begin
        n = 0;
        if (!e.ev.mem_error && rnd(100) < (big ? 90 : 40)) begin
          n = 1 + rnd(big ? 60 : max_recs);
        end
        if (10'(wp[g] + 10'(n) - free_point(g)) > 10'd480) n = 0;
        if (!e.ev.mem_error && rnd(
                100
            ) < 15 && 10'(wp[g] - last_start[g]) < 10'd300 &&
                (tq.size() == 0 || 10'(last_start[g] - free_point(
                g
            )) < 10'd512)) begin
          e.ev.start[g] = last_start[g];
        end else begin
          e.ev.start[g] = wp[g];
        end
        for (int i = 0; i < n; i++) begin
          mem[g][wp[g][8:0]] = '{
              ts: t + 9'(rnd(4)),
              column: 3'($urandom),
              row: 9'($urandom),
              tot: 4'($urandom)
          };
          mem_bad[g][wp[g][8:0]] = rnd(1000) < p_bad;
          wp[g] = wp[g] + 1'b1;
        end
        e.ev.stop[g]  = e.ev.mem_error ? e.ev.start[g] : wp[g];
        last_start[g] = e.ev.start[g];
      end
    end
    expect_events(e);
    tq.push_back(e);
    chk.push_back(e);
  endfunction

  // STREAM CHECKER
  function automatic void idle_rule_word(input exp_entry e);
    if (e.cap == Exempt) return;
    // A dropped record excuses one IDLE word while its event still has
    // words to send, and at most two strobes after it was dropped.
    while (idle_x.size() != 0) begin
      if (idle_x[0].x >= e.cap + 3) begin
        int found;
        n_idle_checked++;
        found = -1;
        foreach (allowance[i]) begin
          if (found < 0 && allowance[i].id >= idle_x[0].first_id &&
              allowance[i].last_x >= idle_x[0].x) begin
            found = i;
          end
        end
        if (found >= 0) begin
          allowance.delete(found);
          n_idle_allowed++;
        end else if (strict_idle) begin
          error($sformatf(
                "IDLE in crossing %0d before a word of entry %0d captured in %0d",
                idle_x[0].x,
                e.id,
                e.cap
                ));
        end
      end
      void'(idle_x.pop_front());
    end
  endfunction

  // Cut event: header, a prefix of the hits, and a RESYNC trailer
  function automatic void check_cut_trailer(input exp_entry e, input exp_event x,
                                            input logic [31:0] w);
    int bad_before;
    int bad_next;
    int seen;
    bit mem_must;
    bit mem_may;
    seen = 0;
    bad_before = 0;
    bad_next = 0;
    foreach (x.good[i]) begin
      if (x.good[i]) begin
        seen++;
      end else if (seen < nhits) begin
        bad_before++;
      end else if (seen == nhits) begin
        bad_next++;
      end
    end
    mem_must = e.ev.mem_error || bad_before != 0;
    mem_may  = mem_must || bad_next != 0;
    check(w[31:30] == 2'b11 && w[14] && w[13:8] == '0, "RESYNC trailer format");
    check(int'(w[29:20]) == nhits, $sformatf(
          "RESYNC trailer hit count %0d, %0d sent", w[29:20], nhits));
    check(w[7:0] == crc_run, "RESYNC trailer CRC");
    check(w[19] == e.skip, "RESYNC trailer SKIPPED");
    check(!w[18] || x.trailer[18], "RESYNC trailer TRUNCATED");
    check(w[17] == x.trailer[17], "RESYNC trailer HITS_LOST");
    check(w[16] == mem_must || (mem_may && w[16]), "RESYNC trailer MEM_ERROR");
    check(w[15] == x.trailer[15], "RESYNC trailer NO_DATA");
  endfunction

  // Returns 1 if the word ends an entry
  function automatic bit take_word(input logic [31:0] w, input longint strobe_at);
    exp_entry e;
    exp_event x;
    bit done;
    forever begin
      if (chk.size() == 0) begin
        error($sformatf("word %08h with no event expected", w));
        return 1'b0;
      end
      e = chk[0];
      if (pos == 0 && e.cut && (ev_idx >= e.events.size() || w != e.events[ev_idx].header)) begin
        // The cut entry sent no further event.
        check(!e.cut_pop, $sformatf(
              "entry %0d was popped at RESYNC but sent no RESYNC trailer", e.id));
        n_cut_silent++;
        void'(chk.pop_front());
        ev_idx = 0;
        continue;
      end
      break;
    end
    idle_rule_word(e);
    x = e.events[ev_idx];
    done = 1'b0;
    if (pos == 0) begin
      check(w == x.header, $sformatf(
            "entry %0d event %0d header %08h, expected %08h", e.id, ev_idx, w, x.header));
      crc_run = crc_word(8'h00, w);
      nhits = 0;
      pos = 1;
      // The trigger was decoded in crossing cap - 1, so the header leaves in
      // cap + 2 at the latest.
      if (e.quiet && ev_idx == 0) begin
        n_quiet++;
        check(strobe_at <= e.cap + 2, $sformatf(
              "header of entry %0d captured in %0d left in %0d", e.id, e.cap, strobe_at));
      end
    end else if (w[31:30] == 2'b11) begin
      n_trailers_seen++;
      n_trailers_run++;
      if (w[14]) begin
        check(e.cut && e.cut_pop, $sformatf("unexpected RESYNC trailer in entry %0d", e.id));
        check_cut_trailer(e, x, w);
        n_resync_trailers++;
        done = 1'b1;
      end else begin
        check(nhits == x.hits.size(), $sformatf(
              "entry %0d event %0d ended after %0d of %0d hits", e.id, ev_idx, nhits, x.hits.size()
              ));
        check(w == x.trailer, $sformatf(
              "entry %0d event %0d trailer %08h, expected %08h", e.id, ev_idx, w, x.trailer));
        if (w[19]) n_skip_events++;
        if (w[18]) n_truncated++;
        if (w[16]) n_mem_error++;
        ev_idx++;
        if (ev_idx == e.events.size()) begin
          check(!e.cut_pop, $sformatf("entry %0d ended without its RESYNC trailer", e.id));
          done = 1'b1;
        end
      end
      n_events++;
      pos = 0;
      if (done) begin
        void'(chk.pop_front());
        ev_idx = 0;
      end
    end else begin
      check(nhits < x.hits.size() && w == x.hits[nhits], $sformatf(
            "entry %0d hit %0d: %08h, expected %08h",
            e.id,
            nhits,
            w,
            (nhits < x.hits.size()) ? x.hits[nhits] : 32'hx
            ));
      crc_run = crc_word(crc_run, w);
      nhits++;
    end
    return done;
  endfunction

  function automatic void take_strobe(input longint x, input int retired);
    int ends;
    bit seen_idle;
    ends = 0;
    seen_idle = 1'b0;
    if (chk.size() != 0 && chk[0].cap != Exempt && chk[0].cap + 3 <= x) n_rule_strobes++;
    for (int j = 0; j < Links; j++) begin
      if (out_data[j] == Idle) begin
        seen_idle = 1'b1;
        idle_x.push_back('{x: x, first_id: (chk.size() != 0) ? chk[0].id : next_id});
      end else begin
        check(!seen_idle, "a word after an IDLE word in one strobe");
        if (take_word(out_data[j], x)) ends++;
      end
    end
    check(retired == ends, $sformatf("retire %0d at strobe %0d, %0d entries ended", retired, x, ends
          ));
  endfunction

  // RESETS AND RESYNC
  function automatic void model_reset();
    if (flip_xing == xing) n_flips--;
    tq.delete();
    chk.delete();
    pend.delete();
    idle_x.delete();
    ev_idx = 0;
    pos = 0;
    allowance.delete();
    for (int g = 0; g < NumGroups; g++) begin
      wp[g] = 10'($urandom);
      last_start[g] = wp[g];
    end
  endfunction

  function automatic void model_resync(input bit popped);
    exp_entry e;
    int keep;
    keep = 0;
    while (keep < chk.size() && (tq.size() == 0 || chk[keep] != tq[0])) keep++;
    if (tq.size() != 0 && tq[0].presented) begin
      tq[0].cut = 1'b1;
      tq[0].cut_pop = popped;
      keep++;
    end else begin
      check(!popped, "pop at RESYNC without a presented head");
    end
    while (chk.size() > keep) void'(chk.pop_back());
    tq.delete();
    idle_x.delete();
    for (int g = 0; g < NumGroups; g++) last_start[g] = wp[g];
  endfunction

  // CYCLE LOOP
  // Outputs are sampled at the rising edge for the cycle that ends there, and
  // the inputs of the next cycle are set with nonblocking assignments.
  sl_px_tick_t tick_next;
  sl_px_cmd_t cmd_next;
  logic hv_next;
  bit resync_now;
  bit reset_req = 1'b0;
  int reset_hold = 0;
  int start_delay = 0;
  logic [2:0] rst_next;
  int stagger = 0;
  bit in_reset = 1'b1;
  bit strobe_due = 1'b0;
  longint strobe_x = 0;
  bit resync_next = 1'b0;
  bit fresh = 1'b0;
  longint flip_xing = -1;
  int n_evt_event_run = 0;
  int n_trailers_run = 0;
  int limit_next;
  logic [Links-1:0][31:0] held_data;

  task automatic step_cycle();
    bit popped;
    int retired;
    pend_t p;
    logic [2:0] glitch_hv;
    sl_px_cmd_t [2:0] cmd_copies;
    sl_px_tick_t [2:0] tick_copies;

    @(posedge clk);

    // OBSERVE
    popped  = (pop[0] & pop[1]) | (pop[1] & pop[2]) | (pop[0] & pop[2]);
    retired = int'((retire[0] & retire[1]) | (retire[1] & retire[2]) | (retire[0] & retire[2]));
    if (evt[EvEvent]) begin
      n_evt_event++;
      n_evt_event_run++;
    end
    if (evt[EvTmrReadout]) n_tmr_evt++;
    if (evt[EvBufSingle]) n_single_evt++;
    check(!evt[EvBufDouble], "output FIFO double error");
    if (!in_reset && rst_n == 3'b111) begin
      check(out_strobe == strobe_due, $sformatf("out_strobe %0b in cycle %0d", out_strobe, cyc_now
            ));
      if (out_strobe) begin
        take_strobe(strobe_x, retired);
        held_data = out_data;
      end else begin
        check(retired == 0, "retire outside a strobe");
        if (running) check(out_data == held_data, "out_data changed between strobes");
      end
      if (rd_req.valid) begin
        check(running && cyc_now % 2 == 1, "read request outside a read slot");
        check(tq.size() != 0 && head_valid != 3'b000, "read request without a head");
        pend.push_back('{due: cycle + 2, group: int'(rd_req.group), addr: int'(rd_req.addr)});
      end
      if (popped) begin
        check(tq.size() != 0 && tq[0].presented, "pop without a head");
        check(head_valid != 3'b000, "pop while the head is not valid");
      end
      if (resync_now) begin
        model_resync(popped);
      end else if (popped && tq.size() != 0) begin
        void'(tq.pop_front());
        last_pop = cycle;
      end
    end else if (rst_n == 3'b000) begin
      check(out_strobe == 1'b0 && out_data == '0, "outputs in reset");
    end

    // ADVANCE THE TIMEBASE
    cycle++;
    resync_now = 1'b0;
    cmd_next   = '0;
    if (reset_req) begin
      reset_req = 1'b0;
      reset_hold = 3 + rnd(4);
      stagger = rnd(3);
      in_reset = 1'b1;
      running = 1'b0;
      n_resets++;
      model_reset();
    end
    if (reset_hold > 0) begin
      reset_hold--;
      rst_next = 3'b000;
      if (reset_hold == 0) start_delay = 4 + rnd(6);
    end else if (in_reset) begin
      rst_next = 3'b111;
      if (stagger == 1) rst_next = 3'b001;
      if (stagger == 2) rst_next = 3'b011;
      stagger = 0;
      if (start_delay > 0) begin
        start_delay--;
      end else begin
        in_reset = 1'b0;
        fresh = 1'b1;
      end
    end else begin
      rst_next = 3'b111;
    end

    if (!in_reset) begin
      if (fresh) begin
        // The first slot's cycle 0 is a marker cycle, before the slot runs.
        fresh = 1'b0;
        running = 1'b0;
        cyc_now = 0;
        seq_now = 9'($urandom);
        strobe_due = 1'b0;
        held_data = '0;
        n_evt_event_run = 0;
        n_trailers_run = 0;
      end else begin
        strobe_due = running && cyc_now == SlotCycles - 1;
        strobe_x   = xing + 1;
        if (cyc_now == SlotCycles - 1) begin
          cyc_now = 0;
          seq_now++;
          xing++;
        end else begin
          cyc_now++;
          running = 1'b1;
        end
      end
      if (running && cyc_now == 0) begin
        if (resync_next) begin
          resync_now = 1'b1;
          cmd_next.resync = 1'b1;
          resync_next = 1'b0;
          limit = 10'(limit_next);
          n_resyncs++;
        end
        if (make_entries && tq.size() < QueueDepth - 1 && (burst > 0 || rnd(100) < p_entry)) begin
          // Created now, written in cycle 7 of this crossing
          if (burst > 0) burst--;
          make_entry();
        end
      end
    end

    // HEAD
    // A presented head is held until its pop.
    hv_next = 1'b0;
    if (!in_reset && running && tq.size() != 0 && (tq[0].presented || (cycle >= tq[0].visible &&
        cycle >= last_pop + 2 && !present_hold))) begin
      hv_next = 1'b1;
      tq[0].presented = 1'b1;
    end
    if (random_phase && rnd(100) < 3) present_hold = !present_hold;
    if (!random_phase) present_hold = 1'b0;
    if (hv_next && tq[0].presented && head_valid == 3'b000) begin
      // Entries presented after a delay the trigger unit would not add are
      // outside the idle rule.
      if (cycle > tq[0].visible && cycle > last_pop + 2) tq[0].cap = Exempt;
    end

    // RESPONSES
    rd_rsp <= '0;
    if (pend.size() != 0 && pend[0].due == cycle) begin
      p = pend.pop_front();
      if (mem_bad[p.group][p.addr]) begin
        rd_rsp <= '{valid: 1'b1, hit: 25'($urandom), single_err: 1'b0, double_err: 1'b1};
        // A dropped record may cost one word at the next two strobes.
        allowance.push_back('{last_x: xing + 2, id: (tq.size() != 0) ? tq[0].id : -1});
      end else begin
        rd_rsp <= '{
            valid: 1'b1,
            hit: mem[p.group][p.addr],
            single_err: rnd(50) == 0,
            double_err: 1'b0
        };
      end
    end

    // DRIVE
    tick_next   = '{running: running, cyc: 3'(cyc_now), seq: seq_now, since: '0};
    tick_copies = '{default: tick_next};
    cmd_copies  = '{default: cmd_next};
    glitch_hv   = {3{hv_next}};
    if (glitches && !in_reset && rnd(200) == 0) begin
      int k;
      k = rnd(3);
      n_glitches++;
      case (rnd(
          3
      ))
        0: glitch_hv[k] = !glitch_hv[k];
        1: tick_copies[k].cyc = tick_copies[k].cyc ^ 3'(1 << rnd(3));
        default: cmd_copies[k].resync = !cmd_copies[k].resync;
      endcase
    end
    rst_n <= rst_next;
    tick <= tick_copies;
    cmd <= cmd_copies;
    head_valid <= glitch_hv;
    head <= (tq.size() != 0) ? tq[0].ev : sl_px_event_t'($urandom);
    rcfg <= '{
        default: '{
            latency: 9'd100,
            window: 3'd4,
            drain: 5'd16,
            group_mask: 8'hFF,
            size_limit: limit,
            busy_level: 6'd24,
            orbit_len: 12'd3564
        }
    };
  endtask

  // OUTPUT FIFO UPSETS
  // One bit of a word that the next strobe takes is flipped, at most once a
  // crossing, so each flip is one corrected word.
  task automatic flip_fifo_word();
    int level;
    int slot;
    int bit_index;
    logic [4:0] fill;
    fill  = dut.u_fifo.ptr_q.wr_ptr - dut.u_fifo.ptr_q.rd_ptr;
    level = int'(fill);
    if (level == 0 || cyc_now > 4 || !running || in_reset || reset_req) return;
    slot = (int'(dut.u_fifo.ptr_q.rd_ptr) + rnd(level < 4 ? level : 4)) % 16;
    bit_index = rnd(40);
    dut.u_fifo.mem_q[slot][bit_index] = !dut.u_fifo.mem_q[slot][bit_index];
    n_flips++;
    flip_xing = xing;
  endtask

  task automatic run_cycles(input int n, input bit flips);
    for (int i = 0; i < n; i++) begin
      step_cycle();
      if (flips && rnd(64) == 0 && cyc_now == 2) begin
        @(negedge clk);
        flip_fifo_word();
      end
    end
  endtask

  task automatic drain();
    int guard;
    make_entries = 1'b0;
    guard = 0;
    while ((tq.size() != 0 || chk.size() != 0) && guard < 40000) begin
      step_cycle();
      guard++;
    end
    check(tq.size() == 0 && chk.size() == 0, $sformatf(
          "drain left %0d queued, %0d expected", tq.size(), chk.size()));
    run_cycles(SlotCycles * 4, 1'b0);
    make_entries = 1'b1;
  endtask

  task automatic stream_phase(input int crossings, input int entry_pct, input int recs,
                              input int bad, input int big, input int skip_pct);
    p_entry = entry_pct;
    max_recs = recs;
    p_bad = bad;
    p_big = big;
    p_skip = skip_pct;
    random_phase = 1'b0;
    glitches = 1'b0;
    strict_idle = 1'b1;
    run_cycles(crossings * SlotCycles, 1'b0);
    drain();
  endtask

  task automatic random_phase_run(input int crossings);
    random_phase = 1'b1;
    glitches = 1'b1;
    strict_idle = 1'b0;
    p_entry = 40;
    p_bad = 20;
    p_big = 5;
    p_skip = 15;
    max_recs = 6;
    for (int i = 0; i < crossings; i++) begin
      if (rnd(60) == 0) begin
        resync_next = 1'b1;
        limit_next  = (rnd(3) == 0) ? rnd(12) : 1023;
      end
      if (rnd(400) == 0) reset_req = 1'b1;
      if (rnd(5) == 0) burst = 1 + rnd(20);
      run_cycles(SlotCycles, 1'b1);
    end
    glitches = 1'b0;
    random_phase = 1'b0;
    drain();
  endtask

  // ASSERTIONS
  a_pop_one_cycle :
  assert property (@(posedge clk) disable iff (rst_n != 3'b111) (pop == 3'b111) |=> pop == 3'b000);

  // SEQUENCE
  initial begin
    rst_n = 3'b000;
    tick = '0;
    cmd = '0;
    head = '0;
    head_valid = '0;
    rd_rsp = '0;
    rcfg = '0;
    held_data = '0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int a = 0; a < Words; a++) begin
        mem[g][a] = '0;
        mem_bad[g][a] = 1'b0;
      end
    end

    // Reference values of the specification
    check(crc_word(8'h00, 32'h4000_0FFF) == 8'hF3, "CRC of a lone header 0x4000_0FFF");
    check(crc_bytes("123456789") == 8'h37, "CRC-8/GSM-A check value");

    reset_req = 1'b1;
    run_cycles(40, 1'b0);

    // Back-to-back events with hits, empty events and skip runs
    stream_phase(1500, 60, 4, 0, 0, 10);
    stream_phase(1500, 100, 3, 0, 0, 20);
    // Large events and records with double errors
    stream_phase(1500, 50, 8, 30, 10, 10);
    // Size limit and sparse traffic
    resync_next = 1'b1;
    limit_next  = 7;
    run_cycles(SlotCycles * 3, 1'b0);
    stream_phase(1500, 60, 6, 10, 20, 5);
    resync_next = 1'b1;
    limit_next  = 0;
    run_cycles(SlotCycles * 3, 1'b0);
    stream_phase(400, 30, 4, 0, 0, 20);
    resync_next = 1'b1;
    limit_next  = 1023;
    run_cycles(SlotCycles * 3, 1'b0);
    stream_phase(1000, 10, 4, 0, 0, 10);
    // RESYNC in events, resets, TMR glitches and FIFO upsets
    random_phase_run(6000);
    stream_phase(1500, 80, 5, 5, 5, 10);
    random_phase_run(6000);
    limit = 10'd1023;
    stream_phase(1000, 60, 4, 0, 0, 10);

    // NO TMR EVENT WITHOUT A GLITCH
    begin : b_tmr_quiet
      int tmr_before;
      tmr_before = n_tmr_evt;
      stream_phase(300, 60, 4, 0, 0, 10);
      check(n_tmr_evt == tmr_before, $sformatf(
            "%0d TMR events without a glitch", n_tmr_evt - tmr_before));
    end

    // SUMMARY
    check(n_glitches > 0 && n_tmr_evt > 0, "TMR mismatches were counted");
    check(n_flips > 0 && n_single_evt == n_flips, $sformatf(
          "%0d FIFO flips, %0d single-error events", n_flips, n_single_evt));
    check(n_resync_trailers > 0, "RESYNC trailers were seen");
    check(n_truncated > 0 && n_mem_error > 0 && n_skip_events > 0, "flags were exercised");
    check(n_rule_strobes > 5000, "the idle rule was exercised");
    check(n_quiet > 100, "headers after an idle queue were timed");
    check(n_evt_event_run == n_trailers_run, $sformatf(
          "%0d event counts and %0d trailers since the last reset", n_evt_event_run, n_trailers_run
          ));
    $display("tb_sl_px_readout: %0d events, %0d skipped, %0d truncated, %0d MEM_ERROR", n_events,
             n_skip_events, n_truncated, n_mem_error);
    $display("tb_sl_px_readout: %0d RESYNC (%0d RESYNC trailers, %0d silent), %0d resets",
             n_resyncs, n_resync_trailers, n_cut_silent, n_resets);
    $display("tb_sl_px_readout: %0d glitches, %0d TMR events, %0d FIFO flips", n_glitches,
             n_tmr_evt, n_flips);
    $display(
        "tb_sl_px_readout: %0d strobes under the idle rule, %0d IDLE words excused by dropped records",
        n_rule_strobes, n_idle_allowed);
    $display("tb_sl_px_readout: %0d headers timed after an idle queue", n_quiet);
    $display("tb_sl_px_readout: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("tb_sl_px_readout: PASS");
    else $display("tb_sl_px_readout: FAIL");
    $finish;
  end

endmodule
