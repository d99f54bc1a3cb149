// Self-checking testbench of a lane's count array with single and double errors.
`timescale 1ns / 1ps
module tb_sl_px_count;
  import sl_px_pkg::*;

  localparam int unsigned Slots = SL_PX_CFG.count_slots;
  localparam int unsigned EntryW = CountW + 1;
  localparam int unsigned CodeW = EntryW + sl_prim_pkg::sl_ecc_bits(EntryW);
  localparam int unsigned Cycles = 200000;
  localparam int unsigned Seed = 7;

  // DUT
  logic clk = 1'b0;
  logic update = 1'b0;
  logic update_lost = 1'b0;
  logic [SlotAw-1:0] update_slot = '0;
  logic close = 1'b0;
  logic [SlotAw-1:0] close_slot = '0;
  logic clear = 1'b0;
  logic [SlotAw-1:0] clear_slot = '0;
  logic [CountW-1:0] count;
  logic lost;
  logic bad;
  logic update_single;
  logic update_double;
  logic hold_single;
  logic hold_double;

  always #1 clk = ~clk;

  sl_px_hit_count #(
      .CFG(SL_PX_CFG)
  ) u_dut (
      .clk_i          (clk),
      .update_i       (update),
      .update_lost_i  (update_lost),
      .update_slot_i  (update_slot),
      .close_i        (close),
      .close_slot_i   (close_slot),
      .clear_i        (clear),
      .clear_slot_i   (clear_slot),
      .count_o        (count),
      .lost_o         (lost),
      .bad_o          (bad),
      .update_single_o(update_single),
      .update_double_o(update_double),
      .hold_single_o  (hold_single),
      .hold_double_o  (hold_double)
  );

  // MODEL
  // Errors per entry: 0 clean, 1 one flipped bit, 2 a double error.
  int m_count[Slots];
  bit m_lost[Slots];
  int m_err[Slots];
  bit hold_valid = 1'b0;
  int hold_count;
  bit hold_lost;
  int hold_err;

  int errors = 0;
  int checks = 0;
  int n_updates = 0;
  int n_closes = 0;
  int n_update_single = 0;
  int n_update_double = 0;
  int n_hold_single = 0;
  int n_hold_double = 0;
  int n_poison_closed = 0;  // closings of an entry that an update had poisoned
  bit poisoned[Slots];

  function automatic int rnd(input int n);
    return (n <= 0) ? 0 : int'($urandom % n);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("%0t tb_sl_px_count: ERROR %s", $time, msg);
    end
  endfunction

  // UPSETS
  task automatic flip_entry(input int slot, input int bits);
    int b0;
    int b1;
    logic [CodeW-1:0] mask;
    b0 = rnd(CodeW);
    b1 = (b0 + 1 + rnd(CodeW - 1)) % CodeW;
    mask = '0;
    mask[b0] = 1'b1;
    if (bits == 2) mask[b1] = 1'b1;
    u_dut.u_array.mem_q[slot] = u_dut.u_array.mem_q[slot] ^ mask;
    m_err[slot] = bits;
  endtask

  task automatic flip_hold(input int bits);
    int b0;
    int b1;
    b0 = rnd(CodeW);
    b1 = (b0 + 1 + rnd(CodeW - 1)) % CodeW;
    u_dut.hold_q[b0] = !u_dut.hold_q[b0];
    if (bits == 2) u_dut.hold_q[b1] = !u_dut.hold_q[b1];
    hold_err = bits;
  endtask

  // HOLD CHECK
  // A count lost to a double error is given as zero and lost.
  task automatic check_hold();
    if (!hold_valid) return;
    if (hold_err == 2) begin
      check(count == '0 && lost && bad && hold_double && !hold_single, $sformatf(
            "hold with a double error gives count %0d lost %b bad %b", count, lost, bad));
    end else begin
      check(
          count == CountW'(hold_count) && lost == hold_lost && !bad && !hold_double &&
                hold_single == (hold_err == 1),
          $sformatf(
          "hold gives count %0d lost %b bad %b single %b, expected %0d %b, %0d flips",
          count,
          lost,
          bad,
          hold_single,
          hold_count,
          hold_lost,
          hold_err
          ));
    end
  endtask

  initial begin
    void'($urandom(Seed));

    // every entry cleared before use
    for (int s = 0; s < Slots; s++) begin
      @(negedge clk);
      clear = 1'b1;
      clear_slot = SlotAw'(s);
      m_count[s] = 0;
      m_lost[s] = 1'b0;
      m_err[s] = 0;
      poisoned[s] = 1'b0;
    end
    @(negedge clk);
    clear = 1'b0;

    for (int i = 0; i < Cycles; i++) begin
      bit do_close;
      bit do_clear;
      bit do_update;
      int cs;
      int us;
      @(negedge clk);
      check_hold();

      // upsets, only on clean state so that no word takes three flips
      if (rnd(200) == 0) begin
        int s;
        s = rnd(Slots);
        if (m_err[s] == 0) flip_entry(s, 1 + rnd(2));
      end
      if (hold_valid && hold_err == 0 && rnd(300) == 0) begin
        flip_hold(1 + rnd(2));
        #0.1;
        check_hold();
      end

      // this cycle's requests
      do_close = rnd(8) == 0;
      do_clear = !do_close && rnd(8) == 0;
      cs = rnd(Slots);
      us = rnd(Slots);
      if ((do_close || do_clear) && us == cs) us = (us + 1) % Slots;
      do_update = rnd(3) != 0 && m_count[us] < 500;
      close = do_close;
      close_slot = SlotAw'(cs);
      clear = do_clear;
      clear_slot = SlotAw'(cs);
      update = do_update;
      update_slot = SlotAw'(us);
      update_lost = rnd(20) == 0;
      #0.1;
      // The decoder flags are raw, the lane gates them with its update.
      if (do_update) begin
        check(update_double == (m_err[us] == 2) && update_single == (m_err[us] == 1), $sformatf(
              "update of entry %0d flags single %b double %b with %0d flips",
              us,
              update_single,
              update_double,
              m_err[us]
              ));
      end

      // model step at the edge
      if (do_update) begin
        n_updates++;
        if (m_err[us] == 2) begin
          n_update_double++;
          poisoned[us] = 1'b1;
        end else begin
          if (m_err[us] == 1) n_update_single++;
          m_err[us] = 0;
          if (update_lost) m_lost[us] = 1'b1;
          else m_count[us]++;
        end
      end
      if (do_close) begin
        n_closes++;
        hold_valid = 1'b1;
        hold_count = m_count[cs];
        hold_lost  = m_lost[cs];
        hold_err   = m_err[cs];
        if (hold_err == 1) n_hold_single++;
        if (hold_err == 2) n_hold_double++;
        if (hold_err == 2 && poisoned[cs]) n_poison_closed++;
      end
      if (do_close || do_clear) begin
        m_count[cs] = 0;
        m_lost[cs] = 1'b0;
        m_err[cs] = 0;
        poisoned[cs] = 1'b0;
      end
    end

    check(
        n_update_single > 0 && n_update_double > 0 && n_hold_single > 0 &&
              n_hold_double > 0 && n_poison_closed > 0,
        "stimulus reached every case");
    $display("tb_sl_px_count: %0d updates, %0d closings, %0d checks", n_updates, n_closes, checks);
    $display(
        "tb_sl_px_count: single %0d at update %0d at closing, double %0d at update %0d at closing (%0d poisoned)",
        n_update_single, n_hold_single, n_update_double, n_hold_double, n_poison_closed);
    if (errors == 0) $display("tb_sl_px_count: PASS");
    else $display("tb_sl_px_count: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
