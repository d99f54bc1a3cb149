// Self-checking testbench of the weight store against a model of the weight layout and the MAC rings.
`timescale 1ns / 1ps
module tb_sl_store;
  import sl_pkg::*;

  // PAYLOAD TYPES
  typedef sl_types#(SL_CFG)::wbus_t wbus_t;
  typedef sl_types#(SL_CFG)::repair_t repair_t;

  localparam int unsigned MacCycles = SL_CFG.ring_depth;
  localparam int unsigned Groups = SL_CFG.wgroups;
  localparam int unsigned BankWords = SL_CFG.bank_words;
  localparam int unsigned Lanes = SL_CFG.num_lanes;
  localparam int unsigned LanesPerWord = SL_CFG.lanes_per_word;
  localparam int unsigned ConvLanes = 216;
  localparam int unsigned DenseInputs = 96;
  localparam longint InitCycles = longint'(SL_CFG.sram_words);
  localparam int unsigned FillSlots = Groups + 3;
  localparam int unsigned FillCycle = int'(CycMac0) - 3;  // grant for MAC cycle 0
  localparam longint Watchdog = 200000;

  // CLOCK, RESET AND SLOT
  logic clk = 1'b0;
  logic [2:0] rst_n = '0;
  logic rst_vote_n;

  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);
  logic [CycleW-1:0] cyc = '0;
  logic [SeqW-1:0] seq = '0;
  longint now = 0;
  bit run = 1'b1;

  always #1.135 clk = ~clk;

  always @(posedge clk) begin
    cyc <= (cyc == CycleW'(MacCycles - 1)) ? '0 : cyc + 1'b1;
    if (cyc == CycleW'(MacCycles - 1)) begin
      seq <= seq + 1'b1;
    end
    now <= now + 1;
  end

  // DUT
  sl_tick_t [2:0] tick;
  repair_t repair = '0;
  sl_store_cmd_t store_cmd = '0;
  sl_wreq_t wreq = '0;
  wbus_t wbus;
  sl_store_sts_t sts;
  sl_wrsp_t wrsp;
  sl_evt_t evt;

  for (genvar k = 0; k < 3; k++) begin : g_tick
    assign tick[k] = '{cyc: cyc, seq: seq, run: run};
  end

  sl_weight_store #(
      .CFG   (SL_CFG),
      .wreq_t(sl_wreq_t),
      .wrsp_t(sl_wrsp_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_vote_ni(rst_vote_n),
      .tick_i     (tick),
      .repair_i   (repair),
      .store_cmd_i(store_cmd),
      .wreq_i     (wreq),
      .wbus_o     (wbus),
      .store_sts_o(sts),
      .wrsp_o     (wrsp),
      .evt_o      (evt)
  );

  // HELPERS
  int errors = 0;

  function automatic logic maj(input logic [2:0] v);
    return (v[0] & v[1]) | (v[1] & v[2]) | (v[0] & v[2]);
  endfunction

  function automatic int mac_of(input int crossing_cycle);
    return (crossing_cycle + MacCycles - int'(CycMac0)) % MacCycles;
  endfunction

  function automatic void fail(input string msg);
    $display("%0t tb_sl_store: FAIL %s", $time, msg);
    errors++;
  endfunction

  // WEIGHT SET MODEL
  // Lane weights per MAC cycle as the weight layout defines them, and the
  // bank words that hold them.
  logic signed [WeightW-1:0] conv_w[NumTiles][SL_CFG.num_filters][3][3];
  logic signed [WeightW-1:0] dense_w[NumLatent][DenseInputs];
  logic [WeightW-1:0] lane_w[MacCycles][Lanes];
  logic [WordW-1:0] bank_model[2][BankWords];
  logic [RingWordW-1:0] ring[MacCycles][Lanes];

  function automatic void make_set();
    for (int t = 0; t < NumTiles; t++)
    for (int k = 0; k < SL_CFG.num_filters; k++)
    for (int dy = 0; dy < 3; dy++)
    for (int dx = 0; dx < 3; dx++) conv_w[t][k][dy][dx] = WeightW'($urandom);
    for (int g = 0; g < NumLatent; g++)
    for (int i = 0; i < DenseInputs; i++) dense_w[g][i] = WeightW'($urandom);
    for (int m = 0; m < MacCycles; m++) begin
      for (int n = 0; n < Lanes; n++) begin
        if (m < SL_CFG.conv_cycles) begin
          lane_w[m][n] = (n < ConvLanes) ? conv_w[(n/9)/8][(n/9)%8][(n%9)/3][n%3] : '0;
        end else begin
          int idx;
          idx = 14 * (m - SL_CFG.conv_cycles) + n % 14;
          lane_w[m][n] = (idx < DenseInputs) ? dense_w[n/14][idx] : '0;
        end
      end
    end
  endfunction

  function automatic logic [WordW-1:0] set_word(input int w);
    logic [WordW-1:0] word;
    int m;
    int q;
    m = w / Groups;
    q = w % Groups;
    word = '0;
    for (int b = 0; b < LanesPerWord; b++) begin
      if (LanesPerWord * q + b < Lanes) begin
        word[WeightW*b+:WeightW] = lane_w[m][LanesPerWord*q+b];
      end
    end
    return word;
  endfunction

  function automatic void check_rings(input string name);
    int bad;
    bad = 0;
    for (int m = 0; m < MacCycles; m++) begin
      for (int n = 0; n < Lanes; n++) begin
        if (ring[m][n] !== {^lane_w[m][n], lane_w[m][n]}) begin
          bad++;
          if (bad <= 4) begin
            $display("  ring m=%0d lane=%0d got %h expected %h", m, n, ring[m][n], {^lane_w[m][n],
                                                                                    lane_w[m][n]});
          end
        end
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d ring words differ from the new set", name, bad));
  endfunction

  // SRAM BACKDOOR
  function automatic logic [71:0] peek(input int addr);
    if (addr < 256)
      return {u_dut.u_sram.u_check.mem[addr], u_dut.u_sram.g_bank[0].u_data.mem[addr]};
    return {u_dut.u_sram.u_check.mem[addr], u_dut.u_sram.g_bank[1].u_data.mem[addr-256]};
  endfunction

  // Stored word of a data word, in the SRAM layout {overall parity, check
  // bits 6:0, data}, with check bit i over the data bits whose Hamming
  // position (powers of two skipped) has bit i set.
  function automatic logic [71:0] codeword(input logic [WordW-1:0] data);
    logic [6:0] check;
    int pos;
    check = '0;
    pos   = 2;
    for (int j = 0; j < WordW; j++) begin
      pos++;
      while ((pos & (pos - 1)) == 0) pos++;
      for (int i = 0; i < 7; i++) if (pos[i]) check[i] ^= data[j];
    end
    return {^data ^ ^check, check, data};
  endfunction

  // What the testbench wrote at an address since the last reset.
  function automatic logic [WordW-1:0] written(input int addr);
    return (addr % 256 < BankWords) ? bank_model[addr/256][addr%256] : '0;
  endfunction

  task automatic compare_sram(input string name);
    int bad;
    bad = 0;
    for (int a = 0; a < SL_CFG.sram_words; a++) begin
      if (peek(a) !== codeword(written(a))) begin
        bad++;
        if (bad <= 4)
          $display("  SRAM word %0d is %h, written %h", a, peek(a), codeword(written(a)));
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d SRAM words differ from what was written", name, bad));
  endtask

  task automatic flip(input int addr, input int bit_index);
    @(negedge clk);
    if (bit_index >= WordW) begin
      u_dut.u_sram.u_check.mem[addr][bit_index-WordW] = ~u_dut.u_sram.u_check.mem[addr][bit_index-WordW];
    end else if (addr < 256) begin
      u_dut.u_sram.g_bank[0].u_data.mem[addr][bit_index] =
          ~u_dut.u_sram.g_bank[0].u_data.mem[addr][bit_index];
    end else begin
      u_dut.u_sram.g_bank[1].u_data.mem[addr-256][bit_index] =
          ~u_dut.u_sram.g_bank[1].u_data.mem[addr-256][bit_index];
    end
  endtask

  // MONITOR
  // The ring view of the bus, the loader order, expected repairs and counts
  // of status pulses and events.
  bit monitor_on = 1'b0;
  bit upset = 1'b0;
  longint swap_time = 0;
  bit loading = 1'b0;
  bit active_model = 1'b0;
  bit slot_model = 1'b0;  // bank of the set run by the slot on the bus
  int load_next[MacCycles];
  longint repair_at[$];
  int repair_group_at[$];
  longint last_load_time = 0;
  int last_load_slot = 0;
  int first_load_seq = -1;
  int first_load_cyc = -1;
  int first_load_group = -1;
  int swap_seq = 0;
  int repairs_delivered = 0;
  longint scrub_cancel_seen = 0;
  int cnt_check_done = 0;
  int cnt_check_fail = 0;
  int cnt_load_done = 0;
  int cnt_load_fail = 0;
  int cnt_copy_done = 0;
  int cnt_single = 0;
  int cnt_double = 0;
  int cnt_repair = 0;
  int cnt_tmr = 0;
  longint load_done_time = 0;
  longint load_fail_time = 0;
  longint check_end_time = 0;
  longint copy_done_time = 0;

  always @(posedge clk) begin
    if (monitor_on && rst_n == 3'b111) begin
      logic valid;
      logic [GroupW-1:0] group;
      int mac;
      int word_index;
      logic [WordW-1:0] expected;
      bit is_repair;
      bit counted;

      valid = maj(wbus.valid);
      for (int i = 0; i < GroupW; i++) begin
        group[i] = maj({wbus.group[2][i], wbus.group[1][i], wbus.group[0][i]});
      end
      mac = mac_of(int'(cyc));
      if (mac == 0) slot_model = active_model;

      // copies agree
      if (wbus.valid[0] != wbus.valid[1] || wbus.valid[1] != wbus.valid[2])
        fail("bus valid copies differ");
      if (valid && (wbus.group[0] != wbus.group[1] || wbus.group[1] != wbus.group[2])) begin
        fail("bus group copies differ");
      end
      if (!upset && (sts.active_bank[0] != sts.active_bank[1] ||
                     sts.active_bank[1] != sts.active_bank[2])) begin
        fail("active bank copies differ");
      end

      // expected repair here
      // A repair is counted when its data stage has INIT_DONE set, so one
      // on the bus in the first cycle of INIT_DONE is not.
      counted   = init_at >= 0 && now > init_at;
      is_repair = 1'b0;
      if (repair_at.size() > 0 && repair_at[0] == now) begin
        is_repair = 1'b1;
        if (!valid || group != GroupW'(repair_group_at[0])) begin
          fail($sformatf("repair of group %0d missing at its MAC cycle", repair_group_at[0]));
        end else begin
          repairs_delivered++;
        end
        if (counted && !evt[EvRingRepair]) fail("delivered repair not counted");
        if (!counted && evt[EvRingRepair]) fail("repair delivered before INIT_DONE counted");
        void'(repair_at.pop_front());
        void'(repair_group_at.pop_front());
      end else if (evt[EvRingRepair]) begin
        fail("repair event without an expected repair");
      end

      if (valid) begin
        if (!is_repair) begin
          if (!loading) begin
            fail($sformatf("unexpected bus word, group %0d MAC cycle %0d", group, mac));
          end else if (int'(group) != load_next[mac]) begin
            fail($sformatf(
                 "loader sent group %0d in MAC cycle %0d, expected %0d", group, mac, load_next[mac]
                 ));
          end else begin
            load_next[mac]++;
            last_load_time = now;
            last_load_slot = (int'(seq) - swap_seq - (cyc >= CycMac0 ? 0 : 1) + 256) % 256;
            if (first_load_seq < 0) begin
              first_load_seq   = int'(seq);
              first_load_cyc   = int'(cyc);
              first_load_group = int'(group);
            end
          end
        end
        word_index = Groups * mac + int'(group);
        expected   = bank_model[slot_model][word_index];
        for (int b = 0; b < LanesPerWord; b++) begin
          logic [WeightW-1:0] weight;
          weight = expected[WeightW*b+:WeightW];
          if (wbus.word[b] !== {^weight, weight}) begin
            fail($sformatf(
                 "bus word %0d lane %0d is %h, expected %h",
                 word_index,
                 b,
                 wbus.word[b],
                 {
                   ^weight, weight
                 }
                 ));
          end
          if (LanesPerWord * int'(group) + b < Lanes) begin
            ring[mac][LanesPerWord*int'(group)+b] = wbus.word[b];
          end
        end
      end

      // status pulses and events
      if (maj(sts.check_done)) cnt_check_done++;
      if (maj(sts.check_fail)) cnt_check_fail++;
      if (maj(sts.check_done) || maj(sts.check_fail)) check_end_time = now;
      if (maj(sts.load_done)) begin
        cnt_load_done++;
        load_done_time = now;
        loading = 1'b0;
      end
      if (maj(sts.load_fail)) begin
        cnt_load_fail++;
        load_fail_time = now;
        loading = 1'b0;
      end
      if (maj(sts.copy_done)) begin
        cnt_copy_done++;
        copy_done_time = now;
      end
      if (evt[EvSramSingle]) cnt_single++;
      if (evt[EvSramDouble]) cnt_double++;
      if (evt[EvRingRepair]) cnt_repair++;
      if (evt[EvTmrStore]) cnt_tmr++;
      if ((evt & ~(sl_evt_t'(1) << EvTmrStore | sl_evt_t'(1) << EvSramSingle |
                   sl_evt_t'(1) << EvSramDouble | sl_evt_t'(1) << EvRingRepair)) != '0) begin
        fail("event outside the store's own bits");
      end
    end
  end

  always @(posedge clk) begin
    if (now > Watchdog) begin
      fail("watchdog");
      $display("tb_sl_store: FAIL");
      $finish;
    end
  end

  // INITIALIZATION MODEL
  // The SRAM initialization writes one word per cycle from the first cycle
  // with two copies out of reset. INIT_DONE is set by the edge that ends
  // the FillSlots-th grant cycle of MAC cycle 0 in a running slot, counted
  // from the first cycle after the SRAM initialization.
  bit reset_seen = 1'b0;
  longint sram_ready_at = -1;  // first cycle after the SRAM initialization
  longint init_at = -1;  // first cycle of INIT_DONE
  int fill_count = 0;
  bit [3:0] init_reported;

  always @(posedge clk) begin
    if (rst_n != 3'b111) begin
      reset_seen = 1'b1;
      sram_ready_at = now + 1 + InitCycles;
      init_at = -1;
      fill_count = 0;
      init_reported = '0;
    end else if (reset_seen) begin
      bit init_done;
      init_done = init_at >= 0 && now >= init_at;
      if (u_dut.sram_ready !== (now >= sram_ready_at) && !init_reported[0]) begin
        fail($sformatf(
             "SRAM ready is %b %0d cycles after the expected end of its initialization",
             u_dut.sram_ready,
             now - sram_ready_at
             ));
        init_reported[0] = 1'b1;
      end
      for (int k = 0; k < 3; k++) begin
        if (sts.init_done[k] !== init_done && !init_reported[1]) begin
          fail($sformatf(
               "INIT_DONE copy %0d is %b %0d cycles after the SRAM init, %0d slots counted",
               k,
               sts.init_done[k],
               now - sram_ready_at,
               fill_count
               ));
          init_reported[1] = 1'b1;
        end
      end
      if (wrsp.done && !init_done && !init_reported[2]) begin
        fail("window access served before INIT_DONE");
        init_reported[2] = 1'b1;
      end
      if (maj(store_cmd.check) && !init_done && !init_reported[3]) begin
        fail("check pulse before INIT_DONE");
        init_reported[3] = 1'b1;
      end
      if (!init_done && now >= sram_ready_at && run && int'(cyc) == FillCycle) begin
        fill_count++;
        if (fill_count == FillSlots) init_at = now + 1;
      end
    end
  end

  // BANK-SELECT UPSETS
  // The data macro of a read is picked in its data cycle by the bank bit of
  // the data-stage address, which the three copies of u_result hold. At the
  // falling edge of the data cycle of an armed read (operation and address)
  // one copy of that bit is flipped; the next rising edge reloads it. Each
  // armed read is hit once, and the flip is checked to be in place.
  localparam int unsigned BankBit = SramAw - 1;
  localparam int unsigned NumOps = 16;

  bit inj_armed[NumOps][SL_CFG.sram_words];
  int inj_left = 0;
  int inj_copy = 0;
  int inj_done[NumOps];
  int inj_by_copy[3];

  function automatic logic bank_select(input int k);
    case (k)
      0: return u_dut.u_result.g_copy[0].copy_q[BankBit];
      1: return u_dut.u_result.g_copy[1].copy_q[BankBit];
      default: return u_dut.u_result.g_copy[2].copy_q[BankBit];
    endcase
  endfunction

  task automatic upset_bank_select(input int k);
    case (k)
      0: u_dut.u_result.g_copy[0].copy_q[BankBit] = !u_dut.u_result.g_copy[0].copy_q[BankBit];
      1: u_dut.u_result.g_copy[1].copy_q[BankBit] = !u_dut.u_result.g_copy[1].copy_q[BankBit];
      default: u_dut.u_result.g_copy[2].copy_q[BankBit] = !u_dut.u_result.g_copy[2].copy_q[BankBit];
    endcase
  endtask

  always @(negedge clk) begin
    if (inj_left > 0 && rst_n == 3'b111 &&
        inj_armed[int'(u_dut.result_q.op)][int'(u_dut.result_q.addr)]) begin
      int   k;
      int   addr;
      int   op;
      logic bank;
      bit   in_place;
      k = inj_copy;
      op = int'(u_dut.result_q.op);
      addr = int'(u_dut.result_q.addr);
      bank = u_dut.result_q.addr[BankBit];
      if (bank_select(k) !== bank) begin
        fail($sformatf(
             "bank select of copy %0d is not the bank of read %0d before the upset", k, addr));
      end
      upset_bank_select(k);
      #0.2;
      in_place = bank_select(k) === !bank && u_dut.result_q.addr[BankBit] === bank;
      in_place &= int'(u_dut.result_q.op) == op && int'(u_dut.result_q.addr) == addr;
      if (!in_place) begin
        fail($sformatf(
             "bank select of copy %0d not flipped alone in the data cycle of read %0d", k, addr));
      end
      for (int j = 0; j < 3; j++) begin
        if (j != k && u_dut.result_copies[j].addr[BankBit] !== bank) begin
          fail($sformatf("copy %0d of the data-stage bank changed by the upset of copy %0d", j, k));
        end
      end
      inj_armed[op][addr] = 1'b0;
      inj_left--;
      inj_done[op]++;
      inj_by_copy[k]++;
    end
  end

  // Arms the reads of op at count addresses from first, for copy k.
  task automatic arm(input sl_store_op_e op, input int first, input int count, input int k);
    inj_copy = k;
    for (int a = first; a < first + count; a++) begin
      if (!inj_armed[int'(op)][a]) begin
        inj_armed[int'(op)][a] = 1'b1;
        inj_left++;
      end
    end
  endtask

  // Waits for every armed read, then disarms what is left.
  task automatic wait_armed(input string name, input int limit);
    int waited;
    waited = 0;
    while (inj_left > 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (inj_left != 0) begin
      fail($sformatf("%s: %0d armed reads never reached the data stage", name, inj_left));
      for (int o = 0; o < NumOps; o++)
      for (int a = 0; a < SL_CFG.sram_words; a++) inj_armed[o][a] = 1'b0;
      inj_left = 0;
    end
  endtask

  // STIMULUS TASKS
  // Returns at the clock edge that starts crossing cycle c.
  task automatic until_cycle(input int c);
    do @(posedge clk); while (int'(cyc) != (c + MacCycles - 1) % MacCycles);
  endtask

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic window(input bit write, input int addr, input logic [WordW-1:0] data,
                        output sl_wrsp_t rsp);
    int waited;
    @(negedge clk);
    wreq   = '{valid: 1'b1, write: write, addr: SramAw'(addr), wdata: data};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!wrsp.done && waited < 4000);
    rsp = wrsp;
    if (!wrsp.done) fail($sformatf("window access to %0d never done", addr));
    @(negedge clk);
    wreq = '0;
  endtask

  task automatic write_shadow_set();
    sl_wrsp_t rsp;
    int base;
    base = active_model ? 0 : 256;
    for (int w = 0; w < BankWords; w++) begin
      window(1'b1, base + w, set_word(w), rsp);
      if (rsp.refused) fail($sformatf("shadow write to %0d refused", base + w));
      bank_model[!active_model][w] = set_word(w);
    end
  endtask

  task automatic send_repair(input int group);
    repair <= '{valid: 1'b1, group: GroupW'(group)};
    repair_at.push_back(now + 1 + 10);
    repair_group_at.push_back(group);
    @(posedge clk);
    repair <= '0;
  endtask

  // Requests in n consecutive cycles, group first + step * i (mod Groups).
  // Back-to-back send_repair calls, whose clear and next set fall in one
  // time step, were seen to lose all but the first request under Verilator.
  task automatic send_repairs(input int n, input int first, input int step);
    for (int i = 0; i < n; i++) begin
      repair <= '{valid: 1'b1, group: GroupW'((first + step * i) % Groups)};
      repair_at.push_back(now + 1 + 10);
      repair_group_at.push_back((first + step * i) % Groups);
      @(posedge clk);
    end
    repair <= '0;
  endtask

  // SRAM error events since the counts given; each failure restarts them.
  task automatic no_ecc_events(input string name, inout int single0, inout int double0);
    if (cnt_single != single0 || cnt_double != double0) begin
      fail($sformatf(
           "%s: %0d SRAM single and %0d double error events",
           name,
           cnt_single - single0,
           cnt_double - double0
           ));
      single0 = cnt_single;
      double0 = cnt_double;
    end
  endtask

  // Reads every SRAM word through the window.
  task automatic read_back(input string name);
    sl_wrsp_t rsp;
    int bad;
    bad = 0;
    for (int a = 0; a < SL_CFG.sram_words; a++) begin
      window(1'b0, a, '0, rsp);
      if (rsp.refused || rsp.rdata !== written(a) || rsp.single_err || rsp.double_err) begin
        bad++;
        if (bad <= 4) begin
          $display("  window read of %0d: %h, single %0d double %0d, written %h", a, rsp.rdata,
                   rsp.single_err, rsp.double_err, written(a));
        end
      end
    end
    if (bad != 0) fail($sformatf("%s: %0d window reads differ from what was written", name, bad));
  endtask

  task automatic run_check(input bit expect_fail);
    int done0;
    int fail0;
    int waited;
    done0 = cnt_check_done;
    fail0 = cnt_check_fail;
    store_cmd.check <= 3'b111;
    @(posedge clk);
    store_cmd.check <= '0;
    waited = 0;
    while (cnt_check_done == done0 && cnt_check_fail == fail0 && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    cycles(2);
    if (expect_fail && (cnt_check_fail != fail0 + 1 || cnt_check_done != done0)) begin
      fail("shadow double error did not fail the check");
    end
    if (!expect_fail && (cnt_check_done != done0 + 1 || cnt_check_fail != fail0)) begin
      fail("clean shadow bank did not pass the check");
    end
  endtask

  task automatic swap_banks();
    until_cycle(0);
    store_cmd.swap <= 3'b111;
    swap_seq  = (int'(seq) + 1) % 256;
    swap_time = now + 1;
    for (int m = 0; m < MacCycles; m++) load_next[m] = 0;
    first_load_seq = -1;
    loading = 1'b1;
    @(posedge clk);
    store_cmd.swap <= '0;
    active_model   <= !active_model;
  endtask

  task automatic wait_load(output bit done);
    int waited;
    waited = 0;
    while (loading && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    done = !loading && load_done_time > load_fail_time;
  endtask

  // A word written by the window after the copy is left out (skip).
  task automatic wait_copy(input int copies_before, input int skip = -1);
    int waited;
    waited = 0;
    while (cnt_copy_done == copies_before && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    if (cnt_copy_done != copies_before + 1) fail("copy_done missing");
    for (int w = 0; w < BankWords; w++) begin
      int active_addr;
      int shadow_addr;
      active_addr = active_model ? 256 + w : w;
      shadow_addr = active_model ? w : 256 + w;
      if (w != skip && peek(shadow_addr) !== peek(active_addr)) begin
        fail($sformatf("shadow word %0d differs from the active bank after the copy", w));
      end
      bank_model[!active_model][w] = bank_model[active_model][w];
    end
  endtask

  task automatic check_load_timing(input string name, input int slots, input int first_seq);
    if (first_load_seq != first_seq || first_load_cyc != int'(CycMac0) || first_load_group != 0) begin
      fail($sformatf(
           "%s: first loader word at crossing %0d cycle %0d group %0d",
           name,
           first_load_seq,
           first_load_cyc,
           first_load_group
           ));
    end
    if (last_load_slot != slots - 1) begin
      fail($sformatf("%s: loader took %0d slots, expected %0d", name, last_load_slot + 1, slots));
    end
    if (load_done_time <= last_load_time || load_done_time > last_load_time + 3) begin
      fail($sformatf(
           "%s: load_done %0d cycles after the last word", name, load_done_time - last_load_time));
    end
    for (int m = 0; m < MacCycles; m++) begin
      if (load_next[m] != Groups)
        fail($sformatf("%s: MAC cycle %0d got %0d words", name, m, load_next[m]));
    end
  endtask

  // Window access waiting through the initialization
  localparam logic [WordW-1:0] AccessData = 64'h3C3C_5A5A_0F0F_1234;
  bit init_access_done = 1'b0;
  sl_wrsp_t init_access_rsp;

  // Reset and initialization. Power-up ring words are repaired by one
  // request in every running cycle from the end of the SRAM initialization
  // to a crossing after INIT_DONE. release_cycle places the last cycle with
  // one copy in reset, idle_crossings holds tick.run low after the SRAM
  // initialization and pause_at drops it for three crossings at that fill
  // count.
  task automatic reset_and_init(input string name, input int release_cycle = -1,
                                input int idle_crossings = 0, input int pause_at = 0,
                                input bit write_access = 1'b0);
    int delivered0;
    int counted0;
    int single0;
    int sent;
    int late;
    bit paused;
    bit zero_checked;
    longint delivery[$];

    // reset
    repair <= '0;
    rst_n  <= 3'b000;
    if (idle_crossings > 0) run <= 1'b0;
    cycles(3);
    if (release_cycle >= 0) until_cycle(release_cycle);
    rst_n <= 3'b001;
    @(posedge clk);
    rst_n <= 3'b111;
    active_model = 1'b0;
    slot_model = 1'b0;
    loading = 1'b0;
    repair_at.delete();
    repair_group_at.delete();
    for (int b = 0; b < 2; b++) for (int w = 0; w < BankWords; w++) bank_model[b][w] = '0;
    monitor_on = 1'b1;

    init_access_done = 1'b0;
    fork
      begin
        cycles(write_access ? int'(InitCycles) + 20 : 100);
        window(write_access, write_access ? 256 + 40 : 7, AccessData, init_access_rsp);
        init_access_done = 1'b1;
      end
    join_none

    // SRAM initialization
    cycles(2);
    while (now + 1 < sram_ready_at - 3) begin
      @(posedge clk);
      if (maj(
              wbus.valid
          ) || maj(
              sts.check_done
          ) || maj(
              sts.load_done
          ) || maj(
              sts.copy_done
          ) || maj(
              sts.check_fail
          ) || maj(
              sts.load_fail
          ) || wrsp.done) begin
        fail($sformatf("%s: output activity during init", name));
      end
    end
    // dropped requests
    for (int i = 0; i < 3; i++) begin
      repair <= '{valid: 1'b1, group: GroupW'(7 * i)};
      @(posedge clk);
    end
    repair <= '0;
    zero_checked = 1'b0;

    // no running slot
    if (idle_crossings > 0) begin
      cycles(2);
      zero_after_init(name);
      zero_checked = 1'b1;
      single0 = cnt_single;
      flip(300, 5);
      cycles(idle_crossings * MacCycles);
      if (init_access_done) fail($sformatf("%s: window access served with tick.run low", name));
      if (peek(300) != '0) fail($sformatf("%s: scrubber did not correct word 300", name));
      if (cnt_single != single0 + 1) begin
        fail($sformatf(
             "%s: %0d single errors with tick.run low, expected 1", name, cnt_single - single0));
      end
      until_cycle(FillCycle);
      run <= 1'b1;
    end

    // ring fill
    delivered0 = repairs_delivered;
    counted0 = cnt_repair;
    sent = 0;
    paused = 1'b0;
    while (init_at < 0 || now < init_at + longint'(MacCycles)) begin
      if (!zero_checked && now >= sram_ready_at + 2) begin
        zero_after_init(name);
        zero_checked = 1'b1;
      end
      if (pause_at > 0 && !paused && fill_count >= pause_at) begin
        paused = 1'b1;
        repair <= '0;
        run <= 1'b0;
        cycles(3 * MacCycles);
        until_cycle(FillCycle + 1);
        run <= 1'b1;
      end else begin
        repair <= '{valid: 1'b1, group: GroupW'((2 + 5 * sent) % Groups)};
        repair_at.push_back(now + 1 + 10);
        repair_group_at.push_back((2 + 5 * sent) % Groups);
        delivery.push_back(now + 1 + 10);
        sent++;
        @(posedge clk);
      end
    end
    repair <= '0;
    cycles(MacCycles + 4);
    late = 0;
    foreach (delivery[i]) if (delivery[i] > init_at) late++;
    $display("tb_sl_store: %s: INIT_DONE %0d cycles after the SRAM init, %0d of %0d repairs later",
             name, init_at - sram_ready_at, late, sent);
    if (repairs_delivered != delivered0 + sent) begin
      fail($sformatf("%s: %0d of %0d repairs delivered", name, repairs_delivered - delivered0, sent
           ));
    end
    if (cnt_repair != counted0 + late) begin
      fail($sformatf(
           "%s: %0d repairs counted, expected the %0d delivered after INIT_DONE",
           name,
           cnt_repair - counted0,
           late
           ));
    end

    // waiting window access
    wait fork;
    if (!init_access_done || init_access_rsp.refused) begin
      fail($sformatf("%s: window access waiting for INIT_DONE not served", name));
    end else if (write_access) begin
      bank_model[1][40] = AccessData;
    end else if (init_access_rsp.rdata != '0 || init_access_rsp.single_err ||
                 init_access_rsp.double_err) begin
      fail($sformatf("%s: window read waiting for INIT_DONE", name));
    end
    cycles(2);
    compare_sram({name, ", after the initialization"});
    if (sts.active_bank != 3'b000) fail($sformatf("%s: bank 1 active after reset", name));
  endtask

  function automatic void zero_after_init(input string name);
    int nonzero;
    nonzero = 0;
    for (int a = 0; a < SL_CFG.sram_words; a++) begin
      if (peek(a) != '0) nonzero++;
    end
    if (nonzero != 0)
      fail($sformatf("%s: %0d words not the zero codeword after init", name, nonzero));
  endfunction

  // TEST SEQUENCE
  initial begin
    sl_wrsp_t rsp;
    bit done;
    int nonzero;
    int single0;
    int double0;
    int repair0;
    int copies0;
    logic [71:0] saved;
    logic [WordW-1:0] new_data;
    bit window_done;
    longint window_done_time;
    bit scrub_during_load;

    // RANDOM START
    cycles(4);
    nonzero = 0;
    for (int a = 0; a < SL_CFG.sram_words; a++) begin
      if (peek(a) != '0) nonzero++;
    end
    if (nonzero < SL_CFG.sram_words / 2) fail("SRAM models did not start from random contents");

    reset_and_init("first reset", -1, 60);
    single0 = cnt_single;
    double0 = cnt_double;

    // WINDOW
    window(1'b1, 5, 64'h0123_4567_89AB_CDEF, rsp);
    if (!rsp.refused) fail("window write to the active bank not refused");
    if (peek(5) != '0) fail("refused window write reached the SRAM");
    window(1'b0, 7, '0, rsp);
    if (rsp.refused || rsp.rdata != '0 || rsp.single_err || rsp.double_err)
      fail("read of active bank");

    // FIRST COMMIT
    make_set();
    write_shadow_set();
    for (int w = 0; w < BankWords; w += 50) begin
      window(1'b0, 256 + w, '0, rsp);
      if (rsp.rdata != bank_model[1][w] || rsp.single_err || rsp.double_err || rsp.refused) begin
        fail($sformatf("window read of shadow word %0d", w));
      end
    end
    run_check(1'b0);
    copies0 = cnt_copy_done;
    // Repairs on the bus in the two cycles before the first swap, in its
    // cycle and in the three after it. (A request in cycle c is delivered in
    // cycle c - 1 of the next crossing.)
    repair0 = cnt_repair;
    until_cycle(10);
    send_repairs(6, 1, 3);
    swap_banks();
    cycles(2);
    if (sts.active_bank != 3'b111) fail("bank 1 not active after the swap");
    wait_load(done);
    if (!done) fail("first load did not finish");
    if (cnt_repair != repair0 + 6) begin
      fail($sformatf("%0d of 6 repairs at the first swap counted", cnt_repair - repair0));
    end
    check_load_timing("first load", Groups, swap_seq);
    check_rings("first load");
    wait_copy(copies0);
    if (cnt_single != single0 || cnt_double != double0) fail("ECC events without injected errors");

    // REPAIR
    repair0 = cnt_repair;
    until_cycle(10);  // MAC cycle 3, a head failed in MAC cycle 2
    send_repair(5);
    until_cycle(1);  // MAC cycle 5
    send_repair(22);
    cycles(30);
    if (cnt_repair != repair0 + 2) fail("repairs not counted");

    // SINGLE ERROR: WINDOW READ AND SCRUBBER
    single0 = cnt_single;
    saved   = peek(256 + 100);
    flip(256 + 100, 17);
    @(posedge clk);
    window(1'b0, 256 + 100, '0, rsp);
    if (rsp.rdata != bank_model[1][100] || !rsp.single_err || rsp.double_err) begin
      fail("window read did not correct a single error");
    end
    saved = peek(256 + 200);
    flip(256 + 200, 68);
    cycles(1500);
    if (peek(
            256 + 100
        ) !== {saved[71:64], bank_model[1][100]} && peek(
            256 + 100
        ) !== peek(
            100
        )) begin
      fail("scrubber did not write back word 100");
    end
    if (peek(256 + 200) !== saved) fail("scrubber did not write back the check bits of word 200");
    if (peek(256 + 100) !== peek(100)) fail("scrubbed word 100 differs from its shadow copy");
    if (cnt_single < single0 + 3) fail("single errors not counted");

    // WINDOW WRITE AGAINST A PENDING WRITE-BACK
    flip(40, 3);
    new_data = 64'h0FED_CBA9_8765_4321;
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!(u_dut.scrub_post && u_dut.result_q.addr == 9'd40) && waited < 2000);
      if (waited >= 2000) fail("scrubber never found the error at word 40");
    end
    wreq <= '{valid: 1'b1, write: 1'b1, addr: 9'd40, wdata: new_data};
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (u_dut.grant_window && u_dut.wb_req && u_dut.wb_addr == 9'd40) scrub_cancel_seen = now;
        if (u_dut.port_q.ce && u_dut.port_q.op == StoreOpScrubWrite && u_dut.port_q.addr == 9'd40) begin
          fail("write-back reached the SRAM although the window write was waiting");
        end
      end while (!wrsp.done && waited < 100);
    end
    wreq <= '0;
    if (scrub_cancel_seen == 0) fail("window write did not meet a pending write-back");
    cycles(600);
    if (peek(40) [WordW-1:0] != new_data) fail("pending write-back overwrote the window write");
    window(1'b0, 40, '0, rsp);
    if (rsp.rdata != new_data || rsp.single_err || rsp.double_err)
      fail("window write after cancel");
    bank_model[0][40] = new_data;

    // SECOND COMMIT WITH COLLISIONS
    make_set();
    write_shadow_set();
    run_check(1'b0);
    copies0 = cnt_copy_done;
    repair0 = cnt_repair;
    until_cycle(0);  // crossing x_w - 1, MAC cycle 4
    send_repair(3);
    until_cycle(3);  // MAC cycle 7, delivered in cycle 2 of x_w
    send_repair(8);

    // These three are read after the swap and still belong to the old set
    until_cycle(5);
    send_repair(17);
    until_cycle(6);
    send_repair(20);
    until_cycle(7);
    send_repair(1);
    swap_banks();
    window_done = 1'b0;
    scrub_during_load = 1'b0;
    until_cycle(6);
    flip(510, 9);
    single0 = cnt_single;
    // The read waits through the load, whose last slot has free cycles after
    // the repair below, and through the copy, so it sees the new set.
    fork
      begin
        sl_wrsp_t held;
        window(1'b0, 256 + 77, '0, held);
        window_done = 1'b1;
        window_done_time = now;
        if (held.rdata != set_word(77) || held.refused) fail("window read held over a load");
      end
    join_none
    repeat (5) until_cycle(0);
    until_cycle(1);  // MAC cycle 5, collides with the loader in the next slot
    send_repair(11);
    while (loading) begin
      @(posedge clk);
      if (cnt_single != single0 && now < swap_time + Groups * MacCycles) scrub_during_load = 1'b1;
    end
    wait fork;
    if (scrub_during_load) fail("scrubber used the port during the load");
    check_load_timing("second load", Groups + 1, swap_seq);
    check_rings("second load");
    if (cnt_repair != repair0 + 6) fail("second commit repairs counted wrongly");
    wait_copy(copies0);
    if (!window_done || window_done_time <= copy_done_time) begin
      fail("window access served before the copy ended");
    end
    cycles(1200);
    if (peek(510) != '0) fail("scrubber did not fix word 510 after the load");

    // SHADOW CHECK FAILURE
    double0 = cnt_double;
    flip(256 + 30, 2);
    flip(256 + 30, 40);
    run_check(1'b1);
    if (cnt_double == double0) fail("double error not counted");
    make_set();
    write_shadow_set();

    // A write to the active bank issued during the check is refused only
    // once the check has ended.
    window_done = 1'b0;
    fork
      begin
        sl_wrsp_t during_check;
        cycles(20);
        window(1'b1, active_model ? 256 + 12 : 12, 64'h1, during_check);
        window_done = 1'b1;
        window_done_time = now;
        if (!during_check.refused) fail("window write to the active bank not refused");
      end
    join_none
    run_check(1'b0);
    wait fork;
    if (!window_done || window_done_time <= check_end_time) begin
      fail("window access served during the check");
    end

    // LOADER FAILURE
    flip(256 + Groups * 6 + 9, 0);
    flip(256 + Groups * 6 + 9, 63);
    copies0 = cnt_copy_done;
    swap_banks();
    wait_load(done);
    if (done || cnt_load_fail == 0) fail("loader did not fail on a double error");
    if (load_next[6] != 9)
      fail($sformatf("loader passed the bad word, MAC cycle 6 at %0d", load_next[6]));
    cycles(2000);
    if (cnt_copy_done != copies0) fail("copy ran after a failed load");

    // TRIPLICATION
    upset = 1'b1;
    @(negedge clk);
    u_dut.u_active.g_copy[2].copy_q = ~u_dut.u_active.g_copy[2].copy_q;
    cycles(4);
    upset = 1'b0;
    if (cnt_tmr != 1) fail($sformatf("%0d TMR mismatch events for one upset", cnt_tmr));
    if (sts.active_bank != 3'b111) fail("active bank copy not restored");

    // RESET DURING A LOAD
    make_set();
    write_shadow_set();
    run_check(1'b0);
    swap_banks();
    repeat (8) until_cycle(0);
    until_cycle(2);
    repair <= '{valid: 1'b1, group: 5'd4};
    wreq   <= '{valid: 1'b1, write: 1'b0, addr: 9'd300, wdata: '0};
    monitor_on = 1'b0;
    @(posedge clk);
    repair <= '0;
    wreq   <= '0;
    reset_and_init("reset during load", 8, 0, 10, 1'b1);
    make_set();
    write_shadow_set();
    run_check(1'b0);
    copies0 = cnt_copy_done;
    swap_banks();

    // A shadow write issued during the load lands after the copy and stays.
    new_data = 64'h5A5A_0123_C3C3_89AB;
    window_done = 1'b0;
    fork
      begin
        sl_wrsp_t during_load;
        cycles(30);
        window(1'b1, active_model ? 99 : 256 + 99, new_data, during_load);
        window_done = 1'b1;
        window_done_time = now;
        if (during_load.refused) fail("window write to the shadow bank refused");
      end
    join_none
    wait_load(done);
    if (!done) fail("load after reset did not finish");
    check_load_timing("load after reset", Groups, swap_seq);
    check_rings("load after reset");
    wait fork;
    wait_copy(copies0, 99);
    if (!window_done || window_done_time <= copy_done_time) begin
      fail("window write served before the copy ended");
    end
    if (peek(active_model ? 99 : 256 + 99) [WordW-1:0] != new_data) begin
      fail("window write during the load did not stay in the shadow bank");
    end
    bank_model[!active_model][99] = new_data;
    cycles(20);
    if (repair_at.size() != 0) fail("repairs left undelivered");

    // BANK-SELECT UPSETS IN THE DATA CYCLE
    // From a reset, three commits, each with every bank-select flip in one
    // copy: scrub reads of every address with the new set written into the
    // shadow bank and no commit yet (a sweep per copy), then every check,
    // load and copy read. Nothing may change: SRAM contents, error events,
    // bus words, check, load and copy results, window reads.
    reset_and_init("bank-select upsets", 9);
    single0 = cnt_single;
    double0 = cnt_double;
    for (int r = 0; r < 3; r++) begin
      string name;
      int shadow_base;
      int load_fail0;
      name = $sformatf("bank-select upsets in copy %0d", r);
      shadow_base = active_model ? 0 : 256;
      make_set();
      write_shadow_set();
      compare_sram({name, ", shadow written"});
      for (int j = 0; j < 3; j++) begin
        arm(StoreOpScrubRead, 0, SL_CFG.sram_words, (r + j) % 3);
        wait_armed({name, ", scrub reads"}, 4 * SL_CFG.sram_words);
      end
      cycles(4);
      compare_sram({name, ", after the scrub reads"});
      no_ecc_events({name, ", scrub reads"}, single0, double0);
      arm(StoreOpCheck, shadow_base, BankWords, r);
      run_check(1'b0);
      wait_armed({name, ", check reads"}, 1);
      compare_sram({name, ", after the check"});
      no_ecc_events({name, ", check reads"}, single0, double0);
      arm(StoreOpLoad, shadow_base, BankWords, r);
      arm(StoreOpCopyRead, shadow_base, BankWords, r);
      copies0 = cnt_copy_done;
      load_fail0 = cnt_load_fail;
      swap_banks();
      wait_load(done);
      if (!done || cnt_load_fail != load_fail0) begin
        fail($sformatf("%s: load not done, %0d LOAD_FAIL", name, cnt_load_fail - load_fail0));
      end
      no_ecc_events({name, ", load reads"}, single0, double0);
      check_load_timing(name, Groups, swap_seq);
      check_rings(name);
      wait_copy(copies0);
      wait_armed({name, ", load and copy reads"}, 1);
      cycles(4);
      compare_sram({name, ", after the load and copy"});
      no_ecc_events({name, ", copy reads"}, single0, double0);
      read_back(name);
      no_ecc_events({name, ", window reads"}, single0, double0);
    end
    $display(
        "tb_sl_store: bank-select flips: scrub %0d, check %0d, load %0d, copy %0d; copies %0d/%0d/%0d",
        inj_done[StoreOpScrubRead], inj_done[StoreOpCheck], inj_done[StoreOpLoad],
        inj_done[StoreOpCopyRead], inj_by_copy[0], inj_by_copy[1], inj_by_copy[2]);
    if (inj_done[StoreOpScrubRead] != 9 * SL_CFG.sram_words || inj_done[StoreOpCheck] != 3 * BankWords ||
        inj_done[StoreOpLoad] != 3 * BankWords || inj_done[StoreOpCopyRead] != 3 * BankWords) begin
      fail("bank-select flips missing");
    end

    if (errors == 0) begin
      $display("tb_sl_store: PASS");
    end else begin
      $display("tb_sl_store: FAIL");
    end
    $finish;
  end

endmodule
