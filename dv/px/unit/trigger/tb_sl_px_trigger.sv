// Self-checking test of the trigger unit against a table and queue model written from the specification.
`timescale 1ns / 1ps
module tb_sl_px_trigger;
  import sl_px_pkg::*;

  // CONSTANTS
  localparam int SlotCycles = 8;
  localparam int Rows = 512;
  localparam int QueueDepth = 32;
  localparam int Runs = 4;
  localparam int RunMax = 65535;
  localparam int NumSeg = 4;
  localparam int SegCodeW = 62;  // 55 data bits and 7 check bits per segment

  // DUT
  logic clk = 1'b0;
  logic [2:0] rst_n;
  logic rst_vote_n;
  sl_px_tick_t [2:0] tick;
  sl_px_rcfg_t [2:0] rcfg;
  sl_px_cmd_t [2:0] cmd;
  sl_px_trig_t [2:0] trig;
  sl_px_row_req_t row_req;
  sl_px_row_rsp_t row_rsp;
  logic [2:0][NumGroups-1:0][PtrW-1:0] free;
  sl_px_event_t head;
  logic [2:0] head_valid;
  logic [2:0] pop;
  logic [2:0][1:0] retire;
  logic busy;
  logic [LevelW-1:0] level;
  logic [15:0] discard;
  sl_px_evt_t evt;
  logic skip_lost;
  logic skip_lost_q;  // aligned with the registered events

  always #1.5625 clk = ~clk;

  always @(posedge clk) skip_lost_q <= skip_lost;

  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);

  sl_px_trigger dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_vote_ni (rst_vote_n),
      .tick_i      (tick),
      .rcfg_i      (rcfg),
      .cmd_i       (cmd),
      .trig_i      (trig),
      .row_req_o   (row_req),
      .row_rsp_i   (row_rsp),
      .free_o      (free),
      .head_o      (head),
      .head_valid_o(head_valid),
      .pop_i       (pop),
      .retire_i    (retire),
      .busy_o      (busy),
      .level_o     (level),
      .discard_o   (discard),
      .skip_lost_o (skip_lost),
      .evt_o       (evt)
  );

  // MODEL TYPES
  typedef logic [NumGroups-1:0][PtrW-1:0] ptrs_t;

  class entry;
    sl_px_event_t ev;
    longint written;  // cycle of the queue write
    longint shown;  // first cycle presented, or -1
    bit quiet;  // entered with no other entry waiting
    bit damaged;  // double error injected
    bit flipped;  // single error injected in the memory
  endclass

  typedef struct {
    logic [15:0] first;
    int count;
  } run_t;

  typedef struct {
    sl_px_row_t row;
    int epoch;  // start the row was written in, -1 for never
  } trow_t;

  // STATE
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint xing = 0;
  int cyc_now = 0;
  bit running = 1'b0;
  logic [8:0] seq_now = '0;
  int since_now = 0;
  int epoch = 0;

  // Run configuration, changed at reset and RESYNC only
  int lat = 40;
  int win = 4;
  int drain = 8;
  int busy_level = 24;

  // Table and lanes
  trow_t table_rows[Rows];
  ptrs_t lane_ptr;
  logic [11:0] bx_now = '0;
  logic [11:0] bx_of[Rows];
  bit bad_row[Rows];  // rows read with a double error in this crossing
  logic [8:0] bad_list[$];
  int p_bad = 0;  // per mille of table reads with a double error
  bit suspect_now = 1'b0;  // a count was lost, rows are marked until RESYNC
  int p_lost_count = 0;  // per mille of closings that lose a count
  int n_lost_counts = 0;
  int n_suspect_events = 0;

  // Commands decided in the previous crossing
  typedef enum int {
    CmdNone,
    CmdTrigger,
    CmdCounterReset,
    CmdResync
  } cmd_e;
  cmd_e decoded = CmdNone;
  logic [15:0] event_count = '0;
  logic [8:0] trig_t = '0;
  logic [15:0] trig_number = '0;

  // Queue model
  entry queue[$];  // entries in the queue, head first
  run_t runs[$];
  bit run_open = 1'b0;
  int count = 0;  // queue count of the crossing
  int entered = 0;  // entries that entered in this crossing
  ptrs_t idle = '0;  // free value of an empty queue
  ptrs_t idle_next = '0;  // value from cycle 3 on
  longint ret_due[$];  // strobe crossings at which popped entries retire
  int exp_skipped = 0;
  int exp_lost = 0;
  int exp_discard = 0;
  bit exp_discard_due = 1'b0;
  int busy_count = 0;  // count that busy follows

  // Readout emulation
  int hold = 0;  // cycles the head stays
  int hold_max = 8;
  bit stall = 1'b0;
  longint head_since = -1;
  logic last_hv = 1'b0;
  sl_px_event_t last_head;
  bit popped_last = 1'b0;

  // Free pointer history
  ptrs_t free_prev;
  bit free_known = 1'b0;
  longint empty_since = -1;

  // Injection and statistics
  bit glitches = 1'b0;
  int n_glitches = 0;
  int n_tmr_evt = 0;
  int n_single_evt = 0;
  int n_double_evt = 0;
  int n_single_flips = 0;
  int n_single_shown = 0;
  int n_double_flips = 0;
  int n_double_shown = 0;
  int n_capture_flips = 0;
  bit capture_flips = 1'b0;
  int n_captured = 0;
  int n_skip_entries = 0;
  int n_skipped = 0;
  int n_lost = 0;
  int n_run_max = 0;
  int n_no_data = 0;
  int n_mem_error = 0;
  int n_hits_lost = 0;
  int n_resyncs = 0;
  int n_resets = 0;
  int n_quiet = 0;
  int n_busy_high = 0;
  int n_free_exact = 0;
  int n_discards = 0;
  bit reset_req = 1'b0;
  int reset_hold = 0;
  int start_delay = 0;
  int stagger = 0;
  bit in_reset = 1'b1;
  bit fresh = 1'b0;
  int p_trigger = 30;
  int p_counter_reset = 2;
  int p_resync = 0;

  function automatic void error(input string msg);
    errors++;
    if (errors < 20) $display("%t ERROR %s", $time, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) error(msg);
  endfunction

  // Hot checks format their message only when they fail.
  `define CHECK(cond, msg) \
    begin \
      checks++; \
      if (!(cond)) error(msg); \
    end

  function automatic int rnd(input int n);
    return int'($urandom_range(n - 1, 0));
  endfunction

  function automatic bit not_after(input logic [9:0] a, input logic [9:0] b);
    // a is at or before b in the circular pointer space
    return 10'(b - a) <= 10'd512;
  endfunction

  // TABLE MODEL
  function automatic bit written(input logic [8:0] r);
    return table_rows[r].epoch == epoch;
  endfunction

  // Crossing b closes in cycle 6 of crossing c = b + D + 1. A lane takes no
  // more records than its memory has free, and marks the crossing lost.
  function automatic void close_row();
    logic [8:0] b;
    logic [NumGroups-1:0] lost;
    b = seq_now - 9'(drain) - 9'd1;
    lost = '0;
    for (int g = 0; g < NumGroups; g++) begin
      int n;
      int room;
      n = (rnd(100) < 40) ? rnd(5) : 0;
      if (rnd(200) == 0) n = 20 + rnd(40);
      room = 512 - int'(10'(lane_ptr[g] - free_prev[g]));
      if (n > room) begin
        n = room;
        lost[g] = 1'b1;
      end
      if (rnd(50) == 0) lost[g] = 1'b1;
      lane_ptr[g] = lane_ptr[g] + 10'(n);
    end
    table_rows[b].row.ends = lane_ptr;
    table_rows[b].row.lost = lost;
    table_rows[b].row.bx   = bx_of[b];
    if (rnd(1000) < p_lost_count) begin
      suspect_now = 1'b1;
      n_lost_counts++;
    end
    table_rows[b].row.suspect = suspect_now;
    table_rows[b].epoch = epoch;
  endfunction

  // CAPTURE MODEL
  // The free value of an empty queue comes from row c - L - 2, which is also
  // row t - 1 of the trigger captured in crossing c.
  function automatic ptrs_t idle_of(input logic [8:0] r, input ptrs_t previous);
    if (!written(r)) return '0;
    if (bad_row[r]) return previous;
    return table_rows[r].row.ends;
  endfunction

  function automatic sl_px_event_t capture(input logic [8:0] t, input logic [15:0] number,
                                           input ptrs_t start);
    sl_px_event_t ev;
    logic [8:0] r;
    bit lost;
    bit marked;
    ev = '0;
    ev.number = number;
    ev.crossing = t;
    ev.bx = 12'hFFF;
    ev.start = start;
    ev.no_data = since_now <= lat;
    ev.mem_error = written(t - 9'd1) && bad_row[t-9'd1];
    marked = written(t - 9'd1) && table_rows[t-9'd1].row.suspect;
    lost = 1'b0;
    for (int i = 0; i < win; i++) begin
      r = t + 9'(i);
      if (written(r) && bad_row[r]) begin
        ev.mem_error = 1'b1;
      end else if (written(r)) begin
        // A row closed after a lost count empties the event but is read as usual.
        marked = marked || table_rows[r].row.suspect;
        lost   = lost || (table_rows[r].row.lost != '0);
        if (i == 0) ev.bx = table_rows[r].row.bx;
        if (i == win - 1) ev.stop = table_rows[r].row.ends;
      end
    end
    ev.hits_lost = lost;
    if (marked) begin
      ev.mem_error = 1'b1;
      n_suspect_events++;
    end
    if (ev.mem_error) ev.stop = start;
    return ev;
  endfunction

  // CROSSING START
  // Cycle 0: retire, count, RESYNC, runs and the crossing's trigger.
  function automatic void crossing_start(input int retired, input bit popped, output bit resync,
                                         output bit counter_reset, output bit trig_valid);
    int count0;
    bit move;
    bit take;
    entry e;
    logic [8:0] free_row;
    resync = decoded == CmdResync;
    counter_reset = decoded == CmdCounterReset;
    trig_valid = decoded == CmdTrigger;

    count0 = count + entered - retired;
    check(count0 >= 0, "retired entries the queue did not count");
    entered = 0;

    // Rows read with a double error in this crossing. Rows not written since
    // the start answer with a random verdict, which the unit must ignore.
    while (bad_list.size() != 0) bad_row[bad_list.pop_front()] = 1'b0;
    free_row = seq_now - 9'(lat) - 9'd2;
    if (rnd(1000) < p_bad) begin
      bad_row[free_row] = 1'b1;
      bad_list.push_back(free_row);
    end
    if (trig_valid) begin
      for (int i = 0; i < win; i++) begin
        if (rnd(1000) < p_bad) begin
          bad_row[trig_t+9'(i)] = 1'b1;
          bad_list.push_back(trig_t + 9'(i));
        end
      end
    end

    if (resync) begin
      exp_discard = queue.size() - int'(popped) + runs.size();
      exp_discard_due = 1'b1;
      count = count0 - (queue.size() - int'(popped));
      queue.delete();
      runs.delete();
      run_open = 1'b0;
      idle = '0;
      idle_next = '0;
      return;
    end

    idle_next = idle_of(free_row, idle);

    move = runs.size() != 0 && count0 < QueueDepth;
    take = trig_valid && runs.size() == int'(move) && count0 + int'(move) < QueueDepth;
    if (move) begin
      e = new();
      e.ev = '0;
      e.ev.skip = 1'b1;
      e.ev.number = runs[0].first;
      e.ev.count = 16'(runs[0].count);
      e.ev.bx = 12'hFFF;
      e.ev.start = idle_next;
      e.ev.stop = idle_next;
      e.written = cycle + 3;
      e.shown = -1;
      e.quiet = queue.size() == 0;
      void'(runs.pop_front());
      queue.push_back(e);
      entered++;
      n_skip_entries++;
    end
    if (take) begin
      e = new();
      e.ev = capture(trig_t, trig_number, idle_next);
      e.written = cycle + SlotCycles - 1;
      e.shown = -1;
      e.quiet = queue.size() == 0;
      if (queue.size() != 0) begin
        for (int g = 0; g < NumGroups; g++) begin
          check(not_after(queue[$].ev.start[g], e.ev.start[g]), "starts in queue order");
        end
      end
      queue.push_back(e);
      entered++;
      n_captured++;
      if (e.ev.no_data) n_no_data++;
      if (e.ev.mem_error) n_mem_error++;
      if (e.ev.hits_lost) n_hits_lost++;
    end else if (trig_valid) begin
      if (runs.size() != 0 && run_open) begin
        runs[$].count++;
        exp_skipped++;
        n_skipped++;
        if (runs[$].count == RunMax) begin
          run_open = 1'b0;
          n_run_max++;
        end
      end else if (runs.size() < Runs) begin
        runs.push_back('{first: trig_number, count: 1});
        run_open = 1'b1;
        exp_skipped++;
        n_skipped++;
      end else begin
        exp_lost++;
        n_lost++;
      end
    end
    if (counter_reset) run_open = 1'b0;
    count = count0;
  endfunction

  // RESET
  function automatic void model_reset();
    queue.delete();
    runs.delete();
    ret_due.delete();
    run_open = 1'b0;
    count = 0;
    entered = 0;
    idle = '0;
    idle_next = '0;
    decoded = CmdNone;
    event_count = '0;
    exp_skipped = 0;
    exp_lost = 0;
    exp_discard_due = 1'b0;
    busy_count = 0;
    free_known = 1'b0;
    last_hv = 1'b0;
    head_since = -1;
    empty_since = -1;
    popped_last = 1'b0;
    lat = 20 + rnd(60);
    win = 1 + rnd(4);
    drain = rnd(lat - win - 3 + 1);
    if (drain > 24) drain = 24;
    busy_level = 1 + rnd(32);
    epoch++;
    suspect_now = 1'b0;
    lane_ptr = '0;
  endfunction

  // QUEUE MEMORY UPSETS
  // Only entries that are neither staged nor being fetched are flipped, so
  // each flip is found when its entry is loaded. Neighbours of a flipped
  // entry are left alone, because two corrections in one cycle count once.
  task automatic flip_queue(input bit two);
    int pos;
    int slot;
    int seg;
    int b0;
    int b1;
    logic [255:0] word;
    if (queue.size() < 6) return;
    pos = 3 + rnd(queue.size() - 4);
    if (queue[pos].written >= cycle || queue[pos].damaged || queue[pos].flipped ||
        queue[pos-1].flipped || queue[pos+1].flipped) begin
      return;
    end
    slot = (int'(dut.u_queue.ctl_q.rd_ptr) + pos) % QueueDepth;
    seg = rnd(NumSeg);
    b0 = seg * SegCodeW + rnd(SegCodeW);
    b1 = seg * SegCodeW + rnd(SegCodeW);
    word = dut.u_queue.u_ram.u_macro.mem[slot];
    word[b0] = !word[b0];
    if (two) begin
      if (b1 == b0) b1 = seg * SegCodeW + (b0 - seg * SegCodeW + 1) % SegCodeW;
      word[b1] = !word[b1];
      queue[pos].damaged = 1'b1;
      n_double_flips++;
    end else begin
      queue[pos].flipped = 1'b1;
      n_single_flips++;
    end
    dut.u_queue.u_ram.u_macro.mem[slot] = word;
  endtask

  // CAPTURE UPSETS
  // One copy of the capture state, load included, is flipped at a time and
  // the vote must hide it.
  task automatic flip_capture();
    int b;
    b = rnd($bits(dut.u_capture.cap_q));
    case (rnd(
        3
    ))
      0: dut.u_capture.u_cap.g_copy[0].copy_q[b] = !dut.u_capture.u_cap.g_copy[0].copy_q[b];
      1: dut.u_capture.u_cap.g_copy[1].copy_q[b] = !dut.u_capture.u_cap.g_copy[1].copy_q[b];
      default: dut.u_capture.u_cap.g_copy[2].copy_q[b] = !dut.u_capture.u_cap.g_copy[2].copy_q[b];
    endcase
    n_capture_flips++;
  endtask

  // The head stage is decoded on the way out, so a flip there never shows.
  task automatic flip_head();
    int b;
    if (!last_hv || popped_last || queue.size() < 2 || queue[0].damaged || queue[1].flipped ||
        cycle <= queue[0].shown + 1) begin
      return;
    end
    b = rnd(NumSeg * SegCodeW);
    dut.u_queue.head_code[b] = !dut.u_queue.head_code[b];
    n_single_flips++;
    n_single_shown++;
  endtask

  // Table reads are answered two cycles later.
  typedef struct {
    longint due;
    logic [8:0] row;
  } rsp_t;
  rsp_t rsp_due[$];

  // CYCLE LOOP
  sl_px_cmd_t cmd_next;
  sl_px_trig_t trig_next;
  logic pop_next;
  logic [1:0] retire_next;
  logic [2:0] rst_next;
  bit resync_now = 1'b0;

  task automatic step_cycle();
    logic hv;
    logic popped;
    ptrs_t free_v;
    bit resync;
    bit counter_reset;
    bit trig_valid;
    int retired;
    sl_px_tick_t [2:0] tick_copies;
    sl_px_cmd_t [2:0] cmd_copies;
    sl_px_trig_t [2:0] trig_copies;
    logic [2:0] pop_copies;
    logic [2:0][1:0] retire_copies;

    @(posedge clk);

    // OBSERVE
    hv = (head_valid[0] & head_valid[1]) | (head_valid[1] & head_valid[2]) |
        (head_valid[0] & head_valid[2]);
    popped = pop_next;
    for (int g = 0; g < NumGroups; g++) begin
      free_v[g] = (free[0][g] & free[1][g]) | (free[1][g] & free[2][g]) | (free[0][g] & free[2][g]);
    end
    if (evt[EvTmrTrigger]) n_tmr_evt++;
    if (rst_vote_n && row_req.valid) rsp_due.push_back('{due: cycle + 2, row: row_req.row});
    if (!rst_vote_n) rsp_due.delete();
    if (evt[EvBufSingle]) n_single_evt++;
    if (evt[EvBufDouble]) n_double_evt++;

    if (!in_reset && rst_n == 3'b111) begin
      // Head
      if (popped_last) check(!hv, "head valid in the cycle after a pop");
      // The queue empties at the end of the RESYNC cycle.
      if (hv && !resync_now) begin
        check(queue.size() != 0, "head valid with an empty queue model");
        if (queue.size() != 0) begin
          if (queue[0].damaged) begin
            check(head.mem_error && !head.skip && head.stop == head.start,
                  "entry with a double error not emptied");
          end else begin
            `CHECK(head == queue[0].ev, $sformatf(
                   "head %0d (skip %0b number %0d count %0d) differs from the model (skip %0b number %0d count %0d)",
                   queue[0].written,
                   head.skip,
                   head.number,
                   head.count,
                   queue[0].ev.skip,
                   queue[0].ev.number,
                   queue[0].ev.count
                   ));
          end
          if (queue[0].shown < 0) begin
            queue[0].shown = cycle;
            if (queue[0].flipped) n_single_shown++;
            if (queue[0].damaged) n_double_shown++;
            // Written in cycle 7 of the capture crossing, so an entry that
            // finds the queue empty is presented by cycle 2 of the next.
            if (queue[0].quiet && !queue[0].ev.skip) begin
              n_quiet++;
              check(cycle <= queue[0].written + 3, $sformatf(
                    "head presented %0d cycles after its write", cycle - queue[0].written));
            end
          end
          if (last_hv) check(head == last_head, "head changed while valid");
        end
      end
      last_head = head;

      // Counter events of cycle 0 appear in cycle 1.
      if (cyc_now == 1 && running) begin
        check(evt[EvSkipped] == (exp_skipped != 0), "EvSkipped");
        check(evt[EvSkipLost] == (exp_lost != 0), "EvSkipLost");
        check(skip_lost_q == (exp_lost != 0), "voted lost trigger");
        exp_skipped = 0;
        exp_lost = 0;
        `CHECK(discard == (exp_discard_due ? 16'(exp_discard) : 16'd0), $sformatf(
               "discard %0d, expected %0d", discard, exp_discard_due ? exp_discard : 0));
        if (exp_discard_due && exp_discard != 0) n_discards++;
        exp_discard_due = 1'b0;
      end else begin
        check(!evt[EvSkipped] && !evt[EvSkipLost] && !skip_lost_q && discard == '0,
              "events outside cycle 1");
      end

      // Count, level and busy
      if (running && cyc_now != 0) begin
        `CHECK(int'(level) == count, $sformatf("level %0d, count %0d", level, count));
      end
      if (running && cyc_now == 2) busy_count = count;
      if (running) begin
        `CHECK(busy == (busy_count >= busy_level), $sformatf(
               "busy %0b with count %0d level %0d", busy, busy_count, busy_level));
        if (busy) n_busy_high++;
      end

      // Free pointers
      if (free_known && !resync_now) begin
        for (int g = 0; g < NumGroups; g++) begin
          `CHECK(10'(free_v[g] - free_prev[g]) <= 10'd512, $sformatf(
                 "free pointer %0d moved back from %0d to %0d", g, free_prev[g], free_v[g]));
        end
      end
      // Starts are in queue order, so the first entry with records bounds
      // the free pointers.
      foreach (queue[i]) begin
        if (!queue[i].ev.skip && !queue[i].damaged) begin
          for (int g = 0; g < NumGroups; g++) begin
            `CHECK(not_after(free_v[g], queue[i].ev.start[g]), $sformatf(
                   "free pointer %0d at %0d past the start %0d of a waiting entry",
                   g,
                   free_v[g],
                   queue[i].ev.start[g]
                   ));
          end
          break;
        end
      end
      if (queue.size() != 0) empty_since = -1;
      else if (empty_since < 0) empty_since = cycle;
      if (running && queue.size() == 0 && cyc_now >= 4 && entered == 0 && empty_since >= 0 &&
          cycle >= empty_since + 2) begin
        check(free_v == idle, "free pointers of an empty queue");
        n_free_exact++;
      end
      if (hv && last_hv && head_since >= 0 && cycle >= head_since + 2 && queue.size() != 0 &&
          !queue[0].damaged) begin
        if (!queue[0].ev.skip) begin
          check(free_v == queue[0].ev.start, "free pointers follow the head");
          n_free_exact++;
        end else if (queue.size() > 1 && !queue[1].damaged && cycle >= queue[1].written + 5) begin
          check(free_v == queue[1].ev.start, "free pointers follow the entry behind a skip entry");
          n_free_exact++;
        end else if (queue.size() == 1 && entered == 0 && cyc_now >= 4) begin
          check(free_v == idle, "free pointers with only a skip entry");
          n_free_exact++;
        end
      end
      if (hv && last_hv && queue.size() != 0 && queue[0].damaged) begin
        check(free_v == free_prev, "free pointers held by an entry with a double error");
      end
      free_prev  = free_v;
      free_known = !resync_now;

      // Table requests go out in cycles 0 to W.
      if (row_req.valid) check(running && cyc_now <= win, "table read outside its cycles");

      // Pop bookkeeping
      if (popped) begin
        check(hv, "pop without a valid head");
        if (!resync_now && queue.size() != 0) void'(queue.pop_front());
      end
    end
    popped_last = popped && !in_reset;
    if (hv && !last_hv) head_since = cycle;
    last_hv = hv && !in_reset;

    // ADVANCE
    cycle++;
    resync_now = 1'b0;
    cmd_next = '0;
    trig_next = '0;
    pop_next = 1'b0;
    retire_next = '0;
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
      if (stagger == 1) rst_next = 3'b010;
      if (stagger == 2) rst_next = 3'b110;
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
        fresh = 1'b0;
        running = 1'b0;
        cyc_now = 0;
        seq_now = 9'($urandom);
        since_now = 0;
        bx_now = '0;
      end else if (cyc_now == SlotCycles - 1) begin
        cyc_now = 0;
        seq_now++;
        xing++;
        since_now = (decoded == CmdResync) ? 0 : (since_now < 1023 ? since_now + 1 : 1023);
        bx_now = (bx_now >= 12'd3563) ? 12'd0 : bx_now + 1'b1;
      end else begin
        cyc_now++;
        if (cyc_now == 1) running = 1'b1;
      end
    end

    if (!in_reset && running) begin
      if (cyc_now == 0) begin
        bx_of[seq_now] = bx_now;
        // Retire entries whose last trailer leaves at this strobe
        retired = 0;
        while (ret_due.size() != 0 && ret_due[0] <= xing && retired < 2) begin
          void'(ret_due.pop_front());
          retired++;
        end
        retire_next = 2'(retired);
        if (decoded == CmdResync) begin
          // The readout pops a head whose header it wrote, with its RESYNC trailer.
          resync_now = 1'b1;
          pop_next   = last_hv && !popped_last && queue.size() != 0 && rnd(4) != 0;
          if (pop_next) ret_due.push_back(xing + 1 + rnd(2));
          n_resyncs++;
        end
        crossing_start(retired, pop_next, resync, counter_reset, trig_valid);
        cmd_next.resync = resync;
        cmd_next.counter_reset = counter_reset;
        if (trig_valid) trig_next = '{valid: 1'b1, crossing: trig_t, number: trig_number};
        if (resync) begin
          epoch++;
          suspect_now = 1'b0;
          lane_ptr = '0;
          event_count = '0;
        end
        if (counter_reset) event_count = '0;
        decoded = CmdNone;
      end
      if (cyc_now == 3) idle = idle_next;
      if (cyc_now == 6 && since_now > drain) close_row();
      if (cyc_now == SlotCycles - 1) begin
        // Fast command of this crossing
        case (rnd(
            1000
        ) < p_resync ? 3 : (rnd(
            100
        ) < p_counter_reset ? 2 : (rnd(
            100
        ) < p_trigger ? 1 : 0)))
          1: begin
            decoded = CmdTrigger;
            trig_t = seq_now - 9'(lat);
            trig_number = event_count;
            event_count++;
          end
          2: decoded = CmdCounterReset;
          3: decoded = CmdResync;
          default: decoded = CmdNone;
        endcase
      end
      // Pop the head after it has stayed for a while
      if (!resync_now && last_hv && !popped_last && !stall && queue.size() != 0) begin
        if (hold > 0) begin
          hold--;
        end else begin
          pop_next = 1'b1;
          hold = rnd(hold_max);
          ret_due.push_back(xing + 1 + int'(cyc_now == SlotCycles - 1) + rnd(3));
        end
      end
    end

    // TABLE RESPONSES
    row_rsp <= '0;
    if (rsp_due.size() != 0 && rsp_due[0].due == cycle) begin
      logic [8:0] r;
      r = rsp_due[0].row;
      void'(rsp_due.pop_front());
      row_rsp <= '{
          valid: 1'b1,
          row:
          written
          (
              r
          ) ?
          table_rows[r].row
          :
          sl_px_row_t
          '(
          {$urandom, $urandom, $urandom, $urandom}
          ),
          written: written(r),
          double_err: written(r) ? bad_row[r] : (rnd(10) == 0)
      };
    end

    // DRIVE
    tick_copies = '{
        default: '{running: running, cyc: 3'(cyc_now), seq: seq_now, since: 10'(since_now)}
    };
    cmd_copies = '{default: cmd_next};
    trig_copies = '{default: trig_next};
    pop_copies = {3{pop_next}};
    retire_copies = '{default: retire_next};
    if (glitches && !in_reset && rnd(150) == 0) begin
      int k;
      k = rnd(3);
      n_glitches++;
      case (rnd(
          5
      ))
        0: trig_copies[k].valid = !trig_copies[k].valid;
        1: pop_copies[k] = !pop_copies[k];
        2: tick_copies[k].cyc = tick_copies[k].cyc ^ 3'(1 << rnd(3));
        3: cmd_copies[k].counter_reset = !cmd_copies[k].counter_reset;
        default: retire_copies[k] = retire_copies[k] ^ 2'(1 + rnd(3));
      endcase
    end
    rst_n <= rst_next;
    tick <= tick_copies;
    cmd <= cmd_copies;
    trig <= trig_copies;
    pop <= pop_copies;
    retire <= retire_copies;
    rcfg <= '{
        default: '{
            latency: 9'(lat),
            window: 3'(win),
            drain: 5'(drain),
            group_mask: 8'hFF,
            size_limit: 10'd1023,
            busy_level: 6'(busy_level),
            orbit_len: 12'd3564
        }
    };
  endtask

  task automatic run_crossings(input int n, input int flips);
    for (int i = 0; i < n * SlotCycles; i++) begin
      step_cycle();
      if (flips != 0 && rnd(flips) == 0 && !in_reset && running && capture_flips) begin
        @(negedge clk);
        flip_capture();
      end else if (flips != 0 && rnd(flips) == 0 && !in_reset && running) begin
        @(negedge clk);
        case (rnd(
            4
        ))
          0: flip_queue(1'b1);
          1: flip_head();
          default: flip_queue(1'b0);
        endcase
      end
    end
  endtask

  task automatic settle();
    p_trigger = 0;
    p_resync = 0;
    stall = 1'b0;
    hold_max = 4;
    run_crossings(400, 0);
    check(queue.size() == 0 && runs.size() == 0, "queue drained");
  endtask

  // SEQUENCE
  initial begin
    rst_n = 3'b000;
    tick = '0;
    cmd = '0;
    trig = '0;
    pop = '0;
    retire = '0;
    row_rsp = '0;
    rcfg = '0;
    free_prev = '0;
    lane_ptr = '0;
    for (int r = 0; r < Rows; r++) begin
      table_rows[r].row = sl_px_row_t'({$urandom, $urandom, $urandom, $urandom});
      table_rows[r].epoch = -1;
      bx_of[r] = '0;
      bad_row[r] = 1'b0;
    end

    reset_req = 1'b1;
    run_crossings(20, 0);

    // Normal traffic with NO_DATA windows after the start
    p_trigger = 40;
    hold_max  = 12;
    run_crossings(3000, 0);

    // Table double errors and queue upsets
    p_bad = 20;
    run_crossings(3000, 300);
    p_bad = 0;

    // Flips in every copy of the capture state
    begin : b_capture_flips
      int tmr_before;
      tmr_before = n_tmr_evt;
      capture_flips = 1'b1;
      p_trigger = 60;
      run_crossings(2000, 20);
      capture_flips = 1'b0;
      check(n_capture_flips > 500 && n_tmr_evt > tmr_before, $sformatf(
            "%0d capture flips, %0d TMR events", n_capture_flips, n_tmr_evt - tmr_before));
    end

    // Counts lost to a double error, each followed by a RESYNC
    p_trigger = 40;
    p_resync = 3;
    p_lost_count = 4;
    run_crossings(4000, 0);
    p_lost_count = 0;
    p_resync = 0;
    check(n_lost_counts > 0 && n_suspect_events > 0, $sformatf(
          "%0d lost counts, %0d events emptied by them", n_lost_counts, n_suspect_events));

    // Queue full, skip runs, COUNTER_RESET closing runs and the fifth run
    for (int i = 0; i < 6; i++) begin
      stall = 1'b1;
      p_trigger = 90;
      p_counter_reset = 3;
      run_crossings(120 + rnd(200), 0);
      stall = 1'b0;
      hold_max = 3;
      run_crossings(200, 0);
    end
    p_counter_reset = 2;
    hold_max = 12;

    // A run that reaches 65,535 triggers
    stall = 1'b1;
    p_trigger = 100;
    p_counter_reset = 0;
    run_crossings(RunMax + 400, 0);
    stall = 1'b0;
    hold_max = 2;
    p_trigger = 30;
    run_crossings(2000, 0);

    // RESYNC, resets and TMR glitches in traffic
    p_counter_reset = 2;
    p_resync = 4;
    p_bad = 10;
    glitches = 1'b1;
    for (int i = 0; i < 40; i++) begin
      stall = rnd(3) == 0;
      hold_max = 2 + rnd(12);
      p_trigger = 20 + rnd(80);
      run_crossings(150 + rnd(150), 200);
      if (rnd(4) == 0) reset_req = 1'b1;
    end
    glitches = 1'b0;
    p_bad = 0;
    settle();

    // NO TMR EVENT WITHOUT A GLITCH
    begin : b_tmr_quiet
      int tmr_before;
      tmr_before = n_tmr_evt;
      p_trigger  = 30;
      run_crossings(300, 0);
      settle();
      check(n_tmr_evt == tmr_before, $sformatf(
            "%0d TMR events without a glitch", n_tmr_evt - tmr_before));
    end

    // SUMMARY
    check(n_run_max > 0, "a run reached 65,535 triggers");
    check(n_lost > 0 && n_skipped > 0 && n_skip_entries > 0, "skip runs and lost triggers");
    check(n_no_data > 0 && n_mem_error > 0 && n_hits_lost > 0, "capture flags");
    check(n_quiet > 100, "head latency after an empty queue");
    check(n_busy_high > 0 && n_discards > 0, "busy and RESYNC discards");
    check(n_glitches > 0 && n_tmr_evt > 0, "TMR mismatches counted");
    check(n_single_evt >= n_single_shown && n_single_evt <= n_single_flips, $sformatf(
          "%0d single-error events for %0d flips (%0d presented)",
          n_single_evt,
          n_single_flips,
          n_single_shown
          ));
    check(n_double_evt == n_double_shown && n_double_shown > 0, $sformatf(
          "%0d double-error events for %0d presented entries", n_double_evt, n_double_shown));
    $display(
        "tb_sl_px_trigger: %0d captured, %0d skip entries, %0d skipped, %0d lost, %0d runs at 65,535",
        n_captured, n_skip_entries, n_skipped, n_lost, n_run_max);
    $display("tb_sl_px_trigger: %0d NO_DATA, %0d MEM_ERROR, %0d HITS_LOST, %0d quiet heads",
             n_no_data, n_mem_error, n_hits_lost, n_quiet);
    $display("tb_sl_px_trigger: %0d RESYNC, %0d resets, %0d discards, %0d exact free checks",
             n_resyncs, n_resets, n_discards, n_free_exact);
    $display("tb_sl_px_trigger: %0d glitches, %0d TMR events, flips %0d single %0d double",
             n_glitches, n_tmr_evt, n_single_flips, n_double_flips);
    $display("tb_sl_px_trigger: %0d capture flips, %0d lost counts, %0d events emptied by them",
             n_capture_flips, n_lost_counts, n_suspect_events);
    $display("tb_sl_px_trigger: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("tb_sl_px_trigger: PASS");
    else $display("tb_sl_px_trigger: FAIL");
    $finish;
  end

  `undef CHECK

endmodule
