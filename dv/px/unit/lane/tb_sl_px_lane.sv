// Self-checking testbench of the drain lanes against a model of the acceptance rules.
`timescale 1ns / 1ps
module tb_sl_px_lane;
  import sl_px_pkg::*;

  localparam int unsigned Groups = NumGroups;
  localparam int unsigned MemWords = SL_PX_CFG.mem_words;
  localparam int unsigned PtrMask = 2 * MemWords - 1;
  localparam int unsigned TsMask = 2 ** TsW - 1;
  localparam int unsigned HammingW = HitCodeW - 1;
  localparam longint EventBound = 8;  // cycles from the take to the counter event
  localparam longint WriteBound = 48;  // cycles from the take to the memory write
  localparam int unsigned HoldBound = 8;  // cycles a conforming drain may wait
  localparam int unsigned FifoDepth = SL_PX_CFG.in_fifo_depth;
  localparam longint Watchdog = 400000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic [2:0] rst_n = '1;  // falls at time 0.5 so that the DUT sees a reset edge
  logic rst_vote_n;
  longint now = 0;

  always #1 clk = ~clk;

  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);

  // TIMING MODEL
  // The slot follows the timing unit: cycle 0 of the first slot is not yet
  // running, the command pulses sit in cycle 0, and RESYNC restarts since(c)
  // and applies the configuration at the crossing boundary.
  logic run_r = 1'b0;
  logic slot_on = 1'b0;
  logic [CycleW-1:0] cyc_r = '0;
  logic [TsW-1:0] seq_r = '0;
  logic [SinceW-1:0] since_r = '0;
  logic resync_r = 1'b0;
  logic resync_plan = 1'b0;  // RESYNC decoded in this crossing
  sl_px_rcfg_t rcfg_r = RcfgReset;
  sl_px_rcfg_t rcfg_next = RcfgReset;
  longint xabs = 0;  // crossing since the first slot, not wrapped
  int pre_slot = 0;

  logic [PtrW-1:0] free_r[Groups];
  logic [Groups-1:0] free_move = '0;
  logic [Groups-1:0] hv_r = '0;
  sl_px_hit_t hd_r[Groups];

  // copy corruption of the inputs, one cycle
  int corrupt_copy = -1;
  logic [$bits(sl_px_tick_t)-1:0] corrupt_tick = '0;
  logic [PtrW-1:0] corrupt_free = '0;

  // DUT
  sl_px_tick_t [2:0] tick;
  sl_px_rcfg_t [2:0] rcfg;
  sl_px_cmd_t [2:0] cmd;
  sl_px_close_t [2:0] close;
  logic [2:0][NumGroups-1:0][PtrW-1:0] free;
  logic [Groups-1:0] hit_valid;
  logic [Groups-1:0][HitW-1:0] hit_data;
  logic [Groups-1:0] hit_ready;
  sl_px_counts_t counts;
  sl_px_mem_wr_t [Groups-1:0] mem_wr;
  logic [CounterW-1:0] discard;
  sl_px_evt_t evt;
  sl_px_close_t close_tb;

  assign close_tb = '{
          valid: since_r > SinceW'(rcfg_r.drain),
          row: seq_r - TsW'(rcfg_r.drain) - 1'b1
      };

  for (genvar k = 0; k < 3; k++) begin : g_copy
    sl_px_tick_t tick_k;

    assign tick_k   = '{running: run_r, cyc: cyc_r, seq: seq_r, since: since_r};
    assign tick[k]  = (corrupt_copy == k) ? tick_k ^ corrupt_tick : tick_k;
    assign rcfg[k]  = rcfg_r;
    assign cmd[k]   = '{resync: resync_r, counter_reset: 1'b0};
    assign close[k] = close_tb;
    for (genvar g = 0; g < Groups; g++) begin : g_free
      assign free[k][g] = (corrupt_copy == k) ? free_r[g] ^ corrupt_free : free_r[g];
    end
  end

  for (genvar g = 0; g < Groups; g++) begin : g_drain
    assign hit_valid[g] = hv_r[g];
    assign hit_data[g]  = hd_r[g];
  end

  sl_px_hit_in #(
      .CFG(SL_PX_CFG)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_vote_ni(rst_vote_n),
      .tick_i     (tick),
      .rcfg_i     (rcfg),
      .cmd_i      (cmd),
      .close_i    (close),
      .free_i     (free),
      .hit_valid_i(hit_valid),
      .hit_data_i (hit_data),
      .hit_ready_o(hit_ready),
      .counts_o   (counts),
      .mem_wr_o   (mem_wr),
      .discard_o  (discard),
      .evt_o      (evt)
  );

  // The hit memory takes the lanes' writes, and random reads check what it
  // holds against the model.
  sl_px_mem_rd_req_t rd_req = '0;
  sl_px_mem_rd_rsp_t rd_rsp;
  sl_px_evt_t evt_mem;

  sl_px_hit_mem #(
      .CFG(SL_PX_CFG)
  ) u_mem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_vote_ni (rst_vote_n),
      .tick_i      (tick),
      .mem_wr_i    (mem_wr),
      .mem_rd_req_i(rd_req),
      .mem_rd_rsp_o(rd_rsp),
      .evt_o       (evt_mem)
  );

  // HELPERS
  int errors = 0;

  function automatic void fail(input string msg);
    $display("%0t tb_sl_px_lane: FAIL %s", $time, msg);
    errors++;
  endfunction

  function automatic int rnd(input int n);
    return (n <= 0) ? 0 : int'($urandom % n);
  endfunction

  // Extended Hamming code, written here from its definition: check bit i at
  // position 2^i covers the positions with bit i set, data fills the other
  // positions from 3 up, and the top bit is the parity of all others.
  function automatic logic [HitCodeW-1:0] encode(input logic [HitW-1:0] data);
    logic [HammingW:1] word;
    logic [HitCodeW-1:0] code;
    int j;
    word = '0;
    j = 0;
    for (int p = 1; p <= HammingW; p++) begin
      if ((p & (p - 1)) != 0) begin
        word[p] = data[j];
        j++;
      end
    end
    for (int i = 0; (1 << i) <= HammingW; i++) begin
      logic parity;
      parity = 1'b0;
      for (int p = 1; p <= HammingW; p++) begin
        if (((p >> i) & 1) == 1 && p != (1 << i)) parity ^= word[p];
      end
      word[1<<i] = parity;
    end
    code = {^word, word};
    return code;
  endfunction

  // Data of a code word with at most one flipped bit, found by trying every
  // flip. A word that no single flip repairs reads as two flips.
  function automatic logic [HitW-1:0] decode(input logic [HitCodeW-1:0] code, output int flips);
    flips = 2;
    if (encode(data_of(code)) == code) begin
      flips = 0;
      return data_of(code);
    end
    for (int b = 0; b < HitCodeW; b++) begin
      logic [HitCodeW-1:0] trial;
      trial = code ^ (HitCodeW'(1) << b);
      if (encode(data_of(trial)) == trial) begin
        flips = 1;
        return data_of(trial);
      end
    end
    return data_of(code);
  endfunction

  function automatic logic [HitW-1:0] data_of(input logic [HitCodeW-1:0] code);
    logic [HitW-1:0] data;
    int j;
    j = 0;
    for (int p = 1; p <= HammingW; p++) begin
      if ((p & (p - 1)) != 0) begin
        data[j] = code[p-1];
        j++;
      end
    end
    return data;
  endfunction

  // MODEL OF THE ACCEPTANCE RULES
  typedef struct {
    longint due;
    int addr;
    logic [HitW-1:0] hit;
    bit poisoned;  // two bits flipped in the FIFO
  } write_exp_t;

  write_exp_t write_q[Groups][$];
  localparam int unsigned KindLate = 0;
  localparam int unsigned KindOrder = 1;
  localparam int unsigned KindFull = 2;

  longint event_q[3][Groups][$];  // cycle by which each expected event must be seen
  int res_m[Groups];
  bit last_valid[Groups];
  longint last_abs[Groups];
  int count_m[Groups][longint];
  bit lost_m[Groups][longint];
  int closing_m[Groups];
  int closing_hist[Groups][4];
  longint discard_exp = 0;
  longint discard_seen = 0;
  int pipe_discards = 0;

  // hit memory image
  typedef struct {
    bit valid;
    int group;
    int addr;
    logic [HitW-1:0] hit;
    int flips;
  } read_exp_t;

  logic [HitW-1:0] mem_m[Groups][MemWords];
  bit mem_valid[Groups][MemWords];
  int mem_flips[Groups][MemWords];
  read_exp_t read_pipe[2];
  longint n_reads = 0;
  longint exp_buf_double = 0;
  longint stage_flip_time[Groups];
  longint exp_mem_single = 0;
  longint exp_mem_double = 0;
  longint n_mem_single = 0;
  longint n_mem_double = 0;

  // statistics
  longint n_taken = 0;
  longint n_accept = 0;
  longint n_late = 0;
  longint n_order = 0;
  longint n_full = 0;
  longint n_masked = 0;
  longint n_closes = 0;
  longint n_resync = 0;
  longint n_resets = 0;
  longint n_single = 0;
  longint n_double = 0;
  longint n_tmr = 0;
  longint n_upsets = 0;
  longint n_quiet_checks = 0;
  bit upsets_on = 1'b0;
  bit upsets_seen = 1'b0;

  function automatic void model_clear();
    for (int g = 0; g < Groups; g++) begin
      write_q[g].delete();
      res_m[g] = 0;
      last_valid[g] = 1'b0;
      count_m[g].delete();
      lost_m[g].delete();
      closing_m[g] = 0;
      for (int i = 0; i < 4; i++) closing_hist[g][i] = 0;
    end
  endfunction

  // One record taken in the cycle just ended.
  function automatic void model_take(input int g, input sl_px_hit_t hit);
    int a;
    int drain;
    longint last_age;
    int used;
    longint ts_abs;
    n_taken++;
    if (resync_plan && cyc_r >= CycleW'(6)) begin
      pipe_discards++;
      return;
    end
    if (!rcfg_r.group_mask[g]) begin
      n_masked++;
      return;
    end
    drain = int'(rcfg_r.drain);
    a = int'((seq_r - hit.ts) & TsW'(TsMask));
    if (a > drain || a > int'(since_r)) begin
      event_q[KindLate][g].push_back(now + EventBound);
      n_late++;
      return;
    end
    last_age = xabs - last_abs[g];
    if (last_valid[g] && last_age <= drain && last_age <= longint'(since_r) && a > last_age) begin
      event_q[KindOrder][g].push_back(now + EventBound);
      n_order++;
      return;
    end
    ts_abs = xabs - a;
    // the free pointers restart with the buffer in cycle 0 of a RESYNC
    used   = (res_m[g] - (resync_r ? 0 : int'(free_r[g]))) & PtrMask;
    if (used >= MemWords) begin
      event_q[KindFull][g].push_back(now + EventBound);
      lost_m[g][ts_abs] = 1'b1;
      n_full++;
      return;
    end
    write_q[g].push_back('{due: now + WriteBound, addr: res_m[g] % MemWords, hit: hit,
                         poisoned: 0});
    res_m[g] = (res_m[g] + 1) & PtrMask;
    last_valid[g] = 1'b1;
    last_abs[g] = ts_abs;
    if (count_m[g].exists(ts_abs)) count_m[g][ts_abs]++;
    else count_m[g][ts_abs] = 1;
    n_accept++;
  endfunction

  function automatic void match_event(input int kind, input int g, input logic seen);
    string name;
    name = $sformatf(
        "%s event of group %0d",
        kind == KindLate ? "late" : kind == KindOrder ? "out-of-order" : "full",
        g
    );
    if (seen) begin
      if (event_q[kind][g].size() == 0) fail({"unexpected ", name});
      else void'(event_q[kind][g].pop_front());
    end
    if (event_q[kind][g].size() != 0 && event_q[kind][g][0] < now) begin
      fail({"missing ", name});
      void'(event_q[kind][g].pop_front());
    end
  endfunction

  // STIMULUS KNOBS
  int p_offer = 30;  // percent per cycle and group
  int p_late = 5;
  int p_future = 2;
  int p_ooo = 5;
  int p_free = 60;  // percent of crossings in which a free pointer moves
  logic [Groups-1:0] free_stall = '0;
  bit conform = 1'b0;  // at most 4 offers per crossing, hold time checked
  bit saturate = 1'b0;  // in-order records in every cycle, write rate checked
  bit resync_want = 1'b0;
  sl_px_rcfg_t resync_cfg = RcfgReset;
  bit reset_want = 1'b0;
  int quiet_group = -1;  // quiet-spell check on this group
  int age_d_group = -1;  // offers a record of age D in cycle 7, and a ready copy flips
  longint n_ready_flips = 0;
  bit quiet_armed = 1'b0;

  longint last_gen[Groups];
  int cluster_left[Groups];
  logic [TsW-1:0] cluster_ts[Groups];
  int offers_this_xing[Groups];
  int hold_time[Groups];
  logic [2:0] took[Groups];  // takes of the last three cycles, newest in bit 0
  bit run_prev = 1'b0;
  longint resync_time = -100;
  int reset_left = 0;
  int release_skew = 0;

  function automatic sl_px_hit_t make_hit(input int g, input longint x);
    sl_px_hit_t hit;
    int kind;
    int drain;
    longint ts_abs;
    drain = int'(rcfg_r.drain);
    kind = rnd(100);
    hit.column = ColumnW'($urandom);
    hit.row = RowW'($urandom);
    hit.tot = TotW'($urandom);
    if (saturate) begin
      ts_abs = x;
    end else if (kind < p_late) begin
      ts_abs = (rnd(4) == 0) ? x - 30 - rnd(480) : x - drain - 1 - rnd(3);
    end else if (kind < p_late + p_future) begin
      ts_abs = x + 1 + rnd(30);
    end else if (kind < p_late + p_future + p_ooo) begin
      ts_abs = last_gen[g] - 1 - rnd(3);
    end else if (cluster_left[g] > 0) begin
      cluster_left[g]--;
      hit.ts = cluster_ts[g];
      return hit;
    end else begin
      longint span;
      span = x - last_gen[g];
      if (span > drain) span = drain;
      if (span < 0) span = 0;
      // ages near D are favoured
      ts_abs = (rnd(2) == 0) ? x - rnd(int'(span) + 1) : x - span + rnd(2);
      if (ts_abs > x) ts_abs = x;
      cluster_left[g] = rnd(4);
      last_gen[g] = ts_abs;
    end
    hit.ts = TsW'(ts_abs & longint'(TsMask));
    cluster_ts[g] = hit.ts;
    return hit;
  endfunction

  // CYCLE PROCESS
  // The edge closes one cycle: the model takes what the DUT saw in it, and
  // the next cycle's inputs are set with nonblocking assignments.
  always @(posedge clk) begin
    logic [Groups-1:0] taken;
    logic [CycleW-1:0] cyc_n;
    logic run_n;
    logic boundary;
    logic [Groups-1:0] move_n;
    now++;

    if (rst_vote_n !== 1'b1) begin
      if (hit_ready != '0) fail("hit_ready high in reset");
      if (evt != '0 || discard != '0) fail("events in reset");
    end

    // CHECKS ON THE CYCLE JUST ENDED
    taken = hv_r & hit_ready;

    if (rst_n == 3'b111 && slot_on) begin
      if (!run_r && hit_ready != '0) fail("hit_ready before the slot runs");

      // events
      for (int g = 0; g < Groups; g++) begin
        match_event(KindLate, g, evt[EvLate+g]);
        match_event(KindOrder, g, evt[EvOrder+g]);
        match_event(KindFull, g, evt[EvFull+g]);
      end
      if (evt[EvBufSingle]) n_single++;
      if (evt[EvBufDouble]) n_double++;
      if (evt[EvTmrHitIn]) n_tmr++;
      if (!upsets_seen && (evt[EvBufSingle] || evt[EvTmrHitIn])) begin
        fail("correction or mismatch counted without an upset");
      end
      discard_seen += longint'(discard);

      // Ready while the FIFO has space. Records taken in the last three
      // cycles may still be under check and hold space.
      for (int g = 0; g < Groups; g++) begin
        int held;
        held = write_q[g].size() + int'(took[g][0]) + int'(took[g][1]) + int'(took[g][2]);
        if (run_r && run_prev && held < FifoDepth && !hit_ready[g]) begin
          fail($sformatf("drain %0d refused with %0d records held", g, held));
        end
        took[g] = {took[g][1:0], taken[g]};
      end
      run_prev = run_r;

      // memory reads, answered two cycles after the request
      if (rd_rsp.valid != read_pipe[1].valid) begin
        fail("memory response outside the read latency");
      end else if (read_pipe[1].valid) begin
        read_exp_t r;
        r = read_pipe[1];
        n_reads++;
        if (r.flips <= 1 && rd_rsp.hit != r.hit) begin
          fail($sformatf(
               "memory of group %0d at %0d read %h, expected %h", r.group, r.addr, rd_rsp.hit, r.hit
               ));
        end
        if (rd_rsp.single_err != (r.flips == 1) || rd_rsp.double_err != (r.flips == 2)) begin
          fail($sformatf(
               "memory of group %0d at %0d: error flags %b%b with %0d flips",
               r.group,
               r.addr,
               rd_rsp.single_err,
               rd_rsp.double_err,
               r.flips
               ));
        end
        if (r.flips == 1) exp_mem_single++;
        if (r.flips == 2) exp_mem_double++;
      end
      if (evt_mem[EvMemSingle]) n_mem_single++;
      if (evt_mem[EvMemDouble]) n_mem_double++;
      if ((evt_mem & ~((sl_px_evt_t'(1) << EvMemSingle) | (sl_px_evt_t'(1) << EvMemDouble))) != '0)
      begin
        fail("memory event outside its own bits");
      end

      // memory writes
      for (int g = 0; g < Groups; g++) begin
        if (mem_wr[g].valid) begin
          if (cyc_r[0] || resync_r) fail($sformatf("write of group %0d outside a write slot", g));
          if (write_q[g].size() == 0) begin
            fail($sformatf("write of group %0d without an accepted record", g));
          end else begin
            write_exp_t exp;
            int flips;
            logic [HitW-1:0] data;
            exp = write_q[g].pop_front();
            // an upset on the way may leave one flipped bit for the readout
            data = decode(mem_wr[g].code, flips);
            mem_m[g][mem_wr[g].addr] = data;
            mem_valid[g][mem_wr[g].addr] = 1'b1;
            mem_flips[g][mem_wr[g].addr] = flips;
            // A flip in the staged code reaches the memory and is left to
            // the readout. Any other flip in the lane is corrected here, and
            // a FIFO word with two flips is written poisoned.
            if (exp.poisoned ? (int'(mem_wr[g].addr) != exp.addr || flips != 2) :
                (int'(mem_wr[g].addr) != exp.addr || data != exp.hit || flips > 1 ||
                 (flips == 1 && now - stage_flip_time[g] > 3))) begin
              fail($sformatf(
                   "group %0d wrote %h at %0d, expected %h at %0d",
                   g,
                   mem_wr[g].code,
                   mem_wr[g].addr,
                   encode(
                       exp.hit
                   ),
                   exp.addr
                   ));
            end
          end
        end else if (saturate && run_r && !cyc_r[0] && !resync_r && write_q[g].size() >= 6) begin
          fail($sformatf("group %0d missed a write slot with records waiting", g));
        end
        if (write_q[g].size() != 0 && write_q[g][0].due < now) begin
          fail($sformatf("accepted record of group %0d not written in time", g));
          void'(write_q[g].pop_front());
        end
      end

      // closing counts
      if (run_r && close_tb.valid && cyc_r >= CycCloseValid) begin
        longint b_abs;
        b_abs = xabs - longint'(rcfg_r.drain) - 1;
        for (int g = 0; g < Groups; g++) begin
          int count_exp;
          bit lost_exp;
          count_exp = count_m[g].exists(b_abs) ? count_m[g][b_abs] : 0;
          lost_exp  = lost_m[g].exists(b_abs) ? lost_m[g][b_abs] : 1'b0;
          if (int'(counts.count[g]) != count_exp || counts.lost[g] != lost_exp) begin
            fail($sformatf(
                 "group %0d crossing %0d: count %0d lost %0d, expected %0d and %0d",
                 g,
                 b_abs,
                 counts.count[g],
                 counts.lost[g],
                 count_exp,
                 lost_exp
                 ));
          end
          if (cyc_r == CycCloseValid) closing_m[g] += count_exp;
        end
        if (cyc_r == CycCloseValid) n_closes++;
      end

      // RESYNC in cycle 0 of the start crossing
      if (resync_r) begin
        for (int g = 0; g < Groups; g++) begin
          discard_exp += longint'((res_m[g] - int'(free_r[g])) & PtrMask);
        end
        discard_exp += pipe_discards;
        pipe_discards = 0;
        model_clear();
        n_resync++;
      end

      if (resync_time == now - 5 && discard_seen != discard_exp) begin
        fail($sformatf("discarded records %0d, expected %0d", discard_seen, discard_exp));
      end

      // records taken
      for (int g = 0; g < Groups; g++) begin
        if (taken[g]) model_take(g, hd_r[g]);
      end

      // drain hold time
      for (int g = 0; g < Groups; g++) begin
        hold_time[g] = (hv_r[g] && !hit_ready[g]) ? hold_time[g] + 1 : 0;
        if (conform && hold_time[g] > HoldBound) fail($sformatf("drain %0d held too long", g));
      end
    end

    // memory read asked in this cycle
    read_pipe[1] = read_pipe[0];
    read_pipe[0] = '{valid: 1'b0, group: 0, addr: 0, hit: '0, flips: 0};
    if (rst_n == 3'b111 && slot_on && rd_req.valid) begin
      read_pipe[0] = '{
          valid: 1'b1,
          group: int'(rd_req.group),
          addr: int'(rd_req.addr),
          hit: mem_m[rd_req.group][rd_req.addr],
          flips: mem_flips[rd_req.group][rd_req.addr]
      };
    end

    // RESET SEQUENCE
    if (reset_want && rst_n == 3'b111 && now - resync_time > 8) begin
      reset_want = 1'b0;
      if (discard_seen != discard_exp) begin
        fail($sformatf("discarded records %0d, expected %0d before reset", discard_seen, discard_exp
             ));
      end
      rst_n  <= '0;
      rd_req <= '0;
      read_pipe[0].valid = 1'b0;
      reset_left = 2 + rnd(4);
      release_skew = rnd(2);
      slot_on <= 1'b0;
      run_r <= 1'b0;
      cyc_r <= '0;
      seq_r <= '0;
      since_r <= '0;
      resync_r <= 1'b0;
      resync_plan <= 1'b0;
      rcfg_r <= RcfgReset;
      hv_r <= '0;
      free_move <= '0;
      for (int g = 0; g < Groups; g++) begin
        free_r[g] <= '0;
        for (int kind = 0; kind < 3; kind++) event_q[kind][g].delete();
        last_gen[g] = 0;
        cluster_left[g] = 0;
      end
      model_clear();
      run_prev = 1'b0;
      for (int g = 0; g < Groups; g++) took[g] = '0;
      pipe_discards = 0;
      discard_exp   = 0;
      discard_seen  = 0;
      n_resets++;
    end else if (rst_n != 3'b111) begin
      // copies released one at a time, one or two cycles apart
      if (reset_left > 0) begin
        reset_left--;
      end else if (rst_n == 3'b000) begin
        rst_n[rnd(3)] <= 1'b1;
        reset_left = release_skew;
      end else begin
        rst_n <= 3'b111;
        pre_slot = 4 + rnd(12);
      end
    end else if (!slot_on) begin
      // FIRST SLOT
      if (pre_slot > 0) begin
        pre_slot--;
      end else begin
        slot_on <= 1'b1;
        cyc_r   <= '0;
        seq_r   <= '0;
        since_r <= '0;
        xabs = 0;
        for (int g = 0; g < Groups; g++) begin
          offers_this_xing[g] = 0;
          last_gen[g] = 0;
        end
      end
    end else begin
      // SLOT ADVANCE
      boundary = cyc_r == CycleW'(SL_PX_CFG.slot_cycles - 1);
      cyc_n = cyc_r + 1'b1;
      run_n = 1'b1;
      run_r <= run_n;
      cyc_r <= cyc_n;
      resync_r <= 1'b0;
      if (boundary) begin
        seq_r <= seq_r + 1'b1;
        xabs++;
        if (resync_plan) begin
          since_r <= '0;
          rcfg_r <= rcfg_next;
          resync_r <= 1'b1;
          resync_plan <= 1'b0;
          resync_time = now + 1;
        end else if (since_r != '1) begin
          since_r <= since_r + 1'b1;
        end
        for (int g = 0; g < Groups; g++) begin
          offers_this_xing[g] = 0;
          for (int i = 3; i > 0; i--) closing_hist[g][i] = closing_hist[g][i-1];
          closing_hist[g][0] = closing_m[g];
        end
        if (resync_want && !resync_plan) begin
          resync_want = 1'b0;
          resync_plan <= 1'b1;
          rcfg_next   <= resync_cfg;
        end
      end

      // memory reads in the read slots, of addresses written before
      rd_req <= '0;
      if (run_r && cyc_n[0] && rnd(2) == 0) begin
        int group;
        int addr;
        group = rnd(Groups);
        addr  = rnd(MemWords);
        if (mem_valid[group][addr]) begin
          rd_req <= '{valid: 1'b1, group: GroupW'(group), addr: MemAw'(addr)};
        end
      end

      // free pointers move at the end of cycle 4, with their drain quiet
      // from cycle 1, because the cycle in which a free counts is not fixed
      move_n = free_move;
      for (int g = 0; g < Groups; g++) begin
        if (resync_r) begin
          free_r[g] <= '0;
          move_n[g] = 1'b0;
        end else if (cyc_r == '0 && saturate) begin
          // far from full, so the drain need not pause
          move_n[g] = 1'b1;
        end else if (cyc_r == '0) begin
          move_n[g] = !free_stall[g] && rnd(100) < p_free && (!hv_r[g] || taken[g]);
        end else if (cyc_r == CycleW'(4) && free_move[g]) begin
          int room;
          room = (closing_hist[g][3] - int'(free_r[g])) & PtrMask;
          if (room > 0 && room <= int'(MemWords)) begin
            free_r[g] <= PtrW'((int'(free_r[g]) + 1 + rnd(room)) & PtrMask);
          end
          move_n[g] = 1'b0;
        end
      end
      free_move <= move_n;

      // drains
      for (int g = 0; g < Groups; g++) begin
        if (!hv_r[g] || taken[g]) begin
          bit offer;
          sl_px_hit_t hit;
          offer = run_r && rnd(100) < p_offer && (saturate || !move_n[g]);
          if (conform && offers_this_xing[g] >= 4) offer = 1'b0;
          if (g == quiet_group) offer = 1'b0;
          if (offer) hit = make_hit(g, xabs);
          if (g == quiet_group && quiet_armed && run_r && !move_n[g] &&
              xabs - last_abs[g] == 515) begin
            // (c - u) mod 512 is 3 and the record's age is 5
            hit = '{ts: TsW'((xabs - 5) & longint'(TsMask)), column: '0, row: 9'd5, tot: 4'd1};
            offer = 1'b1;
            quiet_armed = 1'b0;
            quiet_group = -1;
          end
          if (g == age_d_group && run_r && cyc_n == CycleW'(7) && !resync_plan && !resync_want) begin
            hit = '{
                ts: TsW'((xabs - longint'(rcfg_r.drain)) & longint'(TsMask)),
                column: '0,
                row: 9'd7,
                tot: 4'd2
            };
            offer = 1'b1;
          end
          hv_r[g] <= offer;
          if (offer) begin
            hd_r[g] <= hit;
            offers_this_xing[g]++;
          end
        end
      end
    end

    if (now > Watchdog) begin
      fail("watchdog");
      $display("tb_sl_px_lane: FAIL");
      $finish;
    end
  end

  // UPSETS
  // One flip at a time in a triplicated copy, a SEC-DED buffer word or an
  // input copy. The model is unchanged: every result must stay exact.
  int   upset_lane = 0;
  int   upset_kind = 0;
  int   upset_copy = 0;
  int   upset_index = 0;
  int   upset_bit = 0;
  event upset_go;

  for (genvar g = 0; g < Groups; g++) begin : g_upset
    for (genvar k = 0; k < 3; k++) begin : g_copy
      always @(upset_go) begin
        if (upset_lane == g && upset_copy == k && upset_kind == 0) begin
          u_dut.g_lane[g].u_lane.u_lane.g_copy[k].copy_q[upset_bit%LaneStateW] =
              ~u_dut.g_lane[g].u_lane.u_lane.g_copy[k].copy_q[upset_bit%LaneStateW];
        end
      end
    end
    always @(upset_go) begin
      if (upset_lane == g) begin
        case (upset_kind)
          1: begin
            u_dut.g_lane[g].u_lane.u_fifo.mem_q[upset_index%8][upset_bit%HitCodeW] =
                ~u_dut.g_lane[g].u_lane.u_fifo.mem_q[upset_index%8][upset_bit%HitCodeW];
          end
          2: begin
            u_dut.g_lane[g].u_lane.u_count.u_array.mem_q[upset_index%32][upset_bit%16] =
                ~u_dut.g_lane[g].u_lane.u_count.u_array.mem_q[upset_index%32][upset_bit%16];
          end
          3: begin
            u_dut.g_lane[g].u_lane.port_code_q[upset_bit%HitCodeW] =
                ~u_dut.g_lane[g].u_lane.port_code_q[upset_bit%HitCodeW];
          end
          4: begin
            u_dut.g_lane[g].u_lane.check_code_q[upset_bit%HitCodeW] =
                ~u_dut.g_lane[g].u_lane.check_code_q[upset_bit%HitCodeW];
          end
          5: begin
            u_dut.g_lane[g].u_lane.stage_code_q[upset_bit%HitCodeW] =
                ~u_dut.g_lane[g].u_lane.stage_code_q[upset_bit%HitCodeW];
            stage_flip_time[g] = now;
          end
          6: begin
            u_dut.g_lane[g].u_lane.u_count.hold_q[upset_bit%16] =
                ~u_dut.g_lane[g].u_lane.u_count.hold_q[upset_bit%16];
          end
          default: ;
        endcase
      end
    end
  end

  // Two flips in the next record to be staged: the head, or the one behind
  // it while the head is written in this slot. The lane waits for a cycle in
  // which such a record is in its FIFO.
  int double_lane = -1;

  for (genvar g = 0; g < Groups; g++) begin : g_double
    always @(negedge clk) begin
      if (double_lane == g) begin
        int ahead;
        logic [PtrW-1:0] head;
        int b0;
        ahead = int'(u_dut.g_lane[g].u_lane.lane_q.staged);
        head  = u_dut.g_lane[g].u_lane.lane_q.write + PtrW'(ahead);
        b0    = rnd(HitCodeW);
        if (!upsets_on || rst_n != 3'b111) begin
          double_lane = -1;
        end else if (!cyc_r[0] && !resync_plan && !resync_want && write_q[g].size() > ahead &&
                     u_dut.g_lane[g].u_lane.lane_q.reserve != head) begin
          u_dut.g_lane[g].u_lane.u_fifo.mem_q[head[2:0]][b0] =
              ~u_dut.g_lane[g].u_lane.u_fifo.mem_q[head[2:0]][b0];
          u_dut.g_lane[g].u_lane.u_fifo.mem_q[head[2:0]][(b0+1)%HitCodeW] =
              ~u_dut.g_lane[g].u_lane.u_fifo.mem_q[head[2:0]][(b0+1)%HitCodeW];
          write_q[g][ahead].poisoned = 1'b1;
          exp_buf_double++;
          double_lane = -1;
        end
      end
    end
  end

  // power-up content of the lane buffers, different in every word
  for (genvar g = 0; g < Groups; g++) begin : g_power_up
    initial begin
      for (int i = 0; i < 8; i++) u_dut.g_lane[g].u_lane.u_fifo.mem_q[i] = HitCodeW'($urandom);
      for (int i = 0; i < 32; i++) u_dut.g_lane[g].u_lane.u_count.u_array.mem_q[i] = 16'($urandom);
    end
  end

  int   mflip_group = 0;
  int   mflip_addr = 0;
  int   mflip_bit = 0;
  event mflip_go;

  for (genvar g = 0; g < Groups; g++) begin : g_mem_upset
    for (genvar b = 0; b < 2; b++) begin : g_bank
      always @(mflip_go) begin
        if (mflip_group == g && mflip_addr / 256 == b) begin
          u_mem.g_group[g].u_ram.g_bank[b].u_macro.mem[mflip_addr%256][mflip_bit] =
              ~u_mem.g_group[g].u_ram.g_bank[b].u_macro.mem[mflip_addr%256][mflip_bit];
        end
      end
    end
  end

  localparam int unsigned LaneStateW = 53;  // bits of a lane's triplicated state

  // READY UPSETS
  // hit_ready is the last field of the lane state. One copy flipped right
  // after the edge into cycle 7 must not move it, or a record of age D would
  // be taken in the next crossing and dropped as late.
  for (genvar g = 0; g < Groups; g++) begin : g_ready_flip
    always @(negedge clk) begin
      if (age_d_group == g && run_r && cyc_r == CycleW'(7) && rst_n == 3'b111) begin
        logic ready_before;
        int   k;
        ready_before = hit_ready[g];
        k = rnd(3);
        upsets_seen = 1'b1;
        case (k)
          0:
          u_dut.g_lane[g].u_lane.u_lane.g_copy[0].copy_q[0] = !u_dut.g_lane[g].u_lane.u_lane.g_copy[0].copy_q[0];
          1:
          u_dut.g_lane[g].u_lane.u_lane.g_copy[1].copy_q[0] = !u_dut.g_lane[g].u_lane.u_lane.g_copy[1].copy_q[0];
          default:
          u_dut.g_lane[g].u_lane.u_lane.g_copy[2].copy_q[0] = !u_dut.g_lane[g].u_lane.u_lane.g_copy[2].copy_q[0];
        endcase
        #0.1;
        if (hit_ready[g] !== ready_before)
          fail($sformatf("a flipped ready copy of lane %0d moved hit_ready", g));
        if (ready_before && hv_r[g]) n_ready_flips++;
        age_d_group = -1;
      end
    end
  end

  always @(negedge clk) begin
    corrupt_copy <= -1;
    if (upsets_on && rst_n == 3'b111 && run_r && rnd(40) == 0) begin
      upsets_seen = 1'b1;
      upset_lane  = rnd(Groups);
      upset_kind  = rnd(9);
      upset_copy  = rnd(3);
      upset_index = rnd(32);
      upset_bit   = rnd(int'(LaneStateW));
      n_upsets++;
      if (upset_kind == 7) begin
        corrupt_copy <= upset_copy;
        corrupt_tick <= $bits(sl_px_tick_t)'(1) << rnd($bits(sl_px_tick_t));
        corrupt_free <= PtrW'(1) << rnd(PtrW);
      end else if (upset_kind == 8) begin
        if (double_lane < 0) double_lane = upset_lane;
      end else begin
        ->upset_go;
      end
    end
    // stored records: one flip, or now and then two (bit 31 is not decoded)
    if (upsets_on && rst_n == 3'b111 && run_r && rnd(16) == 0) begin
      int group;
      int addr;
      int first;
      group = rnd(Groups);
      addr  = rnd(MemWords);
      if (mem_valid[group][addr] && mem_flips[group][addr] == 0) begin
        upsets_seen = 1'b1;
        mflip_group = group;
        mflip_addr  = addr;
        first       = rnd(HitCodeW);
        mflip_bit   = first;
        ->mflip_go;
        #0;
        mem_flips[group][addr] = 1;
        if (rnd(5) == 0) begin
          mflip_bit = (first + 1 + rnd(HitCodeW - 1)) % HitCodeW;
          ->mflip_go;
          #0;
          mem_flips[group][addr] = 2;
        end
      end
    end
  end

  // SCENARIO
  task automatic crossings(input int n);
    repeat (n * SL_PX_CFG.slot_cycles) @(posedge clk);
  endtask

  task automatic wait_running();
    do @(posedge clk); while (!(slot_on && run_r));
  endtask

  task automatic do_resync(input sl_px_rcfg_t cfg);
    resync_cfg  = cfg;
    resync_want = 1'b1;
    do @(posedge clk); while (resync_want || !resync_r);
  endtask

  task automatic do_reset();
    reset_want = 1'b1;
    do @(posedge clk); while (reset_want);
    wait_running();
  endtask

  function automatic sl_px_rcfg_t random_cfg();
    sl_px_rcfg_t cfg;
    cfg = RcfgReset;
    cfg.drain = DrainW'(rnd(DrainMax + 1));
    if (rnd(4) == 0) cfg.drain = (rnd(2) == 0) ? '0 : DrainW'(DrainMax);
    cfg.group_mask = (rnd(3) == 0) ? NumGroups'($urandom) : '1;
    return cfg;
  endfunction

  // Group 0 stays quiet for 515 crossings after its last accepted record and
  // then offers a record that a timestamp compared mod 512 would drop as out
  // of order.
  task automatic quiet_spell();
    do @(posedge clk); while (!last_valid[0]);
    quiet_armed = 1'b1;
    quiet_group = 0;
    do @(posedge clk); while (quiet_armed);
    crossings(3);
    n_quiet_checks++;
  endtask

  // The stimulus has its own seed, so that it does not depend on how many
  // flops the simulator fills with random values at time 0.
  localparam int unsigned Seed = 7;

  initial begin
    void'($urandom(Seed));
    for (int g = 0; g < Groups; g++) begin
      free_r[g] = '0;
      hd_r[g] = '0;
      last_gen[g] = 0;
      cluster_left[g] = 0;
      cluster_ts[g] = '0;
      offers_this_xing[g] = 0;
      hold_time[g] = 0;
      took[g] = '0;
      stage_flip_time[g] = -100;
    end
    model_clear();
    read_pipe[0] = '{valid: 1'b0, group: 0, addr: 0, hit: '0, flips: 0};
    read_pipe[1] = read_pipe[0];
    for (int g = 0; g < Groups; g++) begin
      for (int a = 0; a < MemWords; a++) begin
        mem_valid[g][a] = 1'b0;
        mem_flips[g][a] = 0;
      end
    end

    // power-up
    #0.5 rst_n = '0;
    reset_left   = 3;
    release_skew = 1;
    wait_running();

    // ordinary traffic at the reset configuration
    crossings(300);

    // a record of age D offered in cycle 7 while one ready copy flips
    for (int i = 0; i < 60; i++) begin
      age_d_group = rnd(Groups);
      do @(posedge clk); while (age_d_group >= 0);
      crossings(2);
    end

    // ages around D, out-of-order and late records, RESYNC with new settings
    p_late = 15;
    p_ooo  = 15;
    for (int i = 0; i < 6; i++) begin
      sl_px_rcfg_t cfg;
      cfg = random_cfg();
      if (i == 2) cfg.group_mask = 8'b1011_0110;
      crossings(100 + rnd(100));
      do_resync(cfg);
    end

    // memory nearly full: free pointers stall, then catch up
    p_late  = 5;
    p_ooo   = 5;
    p_offer = 60;
    do_resync(RcfgReset);
    free_stall = 8'b1010_0111;
    crossings(400);
    free_stall = '0;
    crossings(200);

    // full memory with a RESYNC in the middle
    free_stall = '1;
    crossings(250);
    do_resync(random_cfg());
    crossings(150);
    free_stall = '0;
    crossings(100);

    // resets in the middle of traffic
    for (int i = 0; i < 3; i++) begin
      crossings(50 + rnd(100));
      do_reset();
    end
    crossings(100);

    // quiet spell on group 0 longer than the timestamp range
    p_offer = 30;
    do_resync(RcfgReset);
    quiet_spell();
    crossings(50);

    // conforming drains: at most 4 offers per crossing, never held long
    conform = 1'b1;
    p_offer = 100;
    p_late = 0;
    p_ooo = 0;
    p_future = 0;
    crossings(200);
    conform  = 1'b0;

    // saturation: a record offered every cycle, 4 written per crossing
    saturate = 1'b1;
    crossings(150);
    saturate = 1'b0;
    p_offer = 30;
    p_late = 10;
    p_ooo = 10;
    p_future = 2;

    // upsets in copies, buffers and input copies, with RESYNC and reset
    upsets_on = 1'b1;
    crossings(300);
    do_resync(random_cfg());
    crossings(200);
    free_stall = 8'b0101_1000;
    crossings(300);
    free_stall = '0;
    do_reset();
    crossings(200);
    upsets_on = 1'b0;
    crossings(20);

    // idle end: every accepted record written, every event seen
    p_offer = 0;
    crossings(20);
    for (int g = 0; g < Groups; g++) begin
      if (write_q[g].size() != 0) fail($sformatf("group %0d has records never written", g));
      if (event_q[KindLate][g].size() + event_q[KindOrder][g].size() +
          event_q[KindFull][g].size() != 0) begin
        fail($sformatf("group %0d has events never counted", g));
      end
    end
    if (discard_seen != discard_exp) begin
      fail($sformatf("discarded records %0d, expected %0d", discard_seen, discard_exp));
    end
    if (n_accept < 10000 || n_late == 0 || n_order == 0 || n_full == 0 || n_masked == 0 ||
        n_resync < 8 || n_resets < 4 || n_quiet_checks != 1) begin
      fail("stimulus did not reach every case");
    end
    if (n_upsets == 0 || n_single == 0 || n_tmr == 0) fail("upsets were not seen corrected");
    if (n_ready_flips < 30) fail($sformatf("%0d ready flips with a record offered", n_ready_flips));
    if (n_double > exp_buf_double || exp_buf_double - n_double > n_resets || exp_buf_double == 0)
    begin
      fail($sformatf("buffer double errors %0d, expected %0d", n_double, exp_buf_double));
    end
    if (n_mem_single > exp_mem_single || exp_mem_single - n_mem_single > n_resets ||
        n_mem_double > exp_mem_double || exp_mem_double - n_mem_double > n_resets) begin
      fail($sformatf(
           "memory corrections %0d and double errors %0d, expected %0d and %0d",
           n_mem_single,
           n_mem_double,
           exp_mem_single,
           exp_mem_double
           ));
    end
    if (n_reads < 5000 || exp_mem_single == 0 || exp_mem_double == 0) begin
      fail("memory reads did not reach every case");
    end

    $display(
        "tb_sl_px_lane: %0d taken, %0d accepted, %0d late, %0d out of order, %0d full, %0d masked",
        n_taken, n_accept, n_late, n_order, n_full, n_masked);
    $display("tb_sl_px_lane: %0d closings, %0d RESYNC, %0d resets, %0d upsets, %0d corrections",
             n_closes, n_resync, n_resets, n_upsets, n_single);
    $display("tb_sl_px_lane: %0d ready copies flipped with a record of age D offered",
             n_ready_flips);
    $display("tb_sl_px_lane: %0d memory reads, %0d corrected, %0d double errors", n_reads,
             n_mem_single, n_mem_double);
    if (errors == 0) begin
      $display("tb_sl_px_lane: PASS");
    end else begin
      $display("tb_sl_px_lane: FAIL (%0d errors)", errors);
    end
    $finish;
  end

endmodule
