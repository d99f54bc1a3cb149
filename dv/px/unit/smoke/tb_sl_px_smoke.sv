// Smoke test of the whole pixel block: a few hits, one trigger, one event on the links.
`timescale 1ns / 1ps
module tb_sl_px_smoke;
  import sl_px_pkg::*;

  localparam int unsigned SlotCycles = 8;
  localparam int unsigned Latency = 400;  // reset values of the run configuration
  localparam int unsigned Window = 2;
  localparam int unsigned Drain = 16;
  localparam int unsigned Target = 100;  // first crossing of the window
  localparam int unsigned TriggerCrossing = Target + Latency;
  localparam logic [7:0] CodeTrigger = 8'h4B;
  localparam logic [31:0] Idle = 32'h2AAA_AAAA;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1.562 clk = ~clk;

  logic rst_n = 1'b1;
  logic bx_marker = 1'b0;
  logic [7:0] fcmd = '0;
  logic [TsW-1:0] ts;
  logic [NumGroups-1:0] hit_valid = '0;
  logic [NumGroups-1:0][HitW-1:0] hit_data = '0;
  logic [NumGroups-1:0] hit_ready;
  logic [NumOutLinks-1:0][WordW-1:0] out_data;
  logic out_strobe;
  logic busy;
  logic sda_oe;

  sl_px_top #(
      .CFG(SL_PX_CFG)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .bx_marker (bx_marker),
      .fcmd      (fcmd),
      .ts        (ts),
      .hit_valid (hit_valid),
      .hit_data  (hit_data),
      .hit_ready (hit_ready),
      .out_data  (out_data),
      .out_strobe(out_strobe),
      .busy      (busy),
      .scl_i     (1'b1),
      .sda_i     (1'b1),
      .sda_oe    (sda_oe),
      .i2c_addr  (3'b000)
  );

  int errors = 0;
  bit monitor_on = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("FAIL %0t: %s", $realtime, msg);
  endfunction

  // HIT PLAN
  // Each hit is offered in the crossing whose ts equals its send value.
  typedef struct {
    int group;
    int stamp;  // timestamp carried by the record
    int send;  // crossing in which the drain offers it
    bit offered;
    logic [ColumnW-1:0] column;
    logic [RowW-1:0] row;
    logic [TotW-1:0] tot;
  } hit_t;

  hit_t hits[$];
  bit hits_on = 1'b0;
  bit trigger_on = 1'b0;

  function automatic hit_t make_hit(int group, int stamp, int send);
    hit_t h;
    h.group = group;
    h.stamp = stamp;
    h.send = send;
    h.offered = 1'b0;
    h.column = ColumnW'($urandom());
    h.row = RowW'($urandom());
    h.tot = TotW'($urandom());
    return h;
  endfunction

  task automatic plan_hits();
    hits = {};
    hits.push_back(make_hit(0, Target, Target));
    hits.push_back(make_hit(0, Target, Target));
    hits.push_back(make_hit(7, Target, Target));
    hits.push_back(make_hit(5, Target - Drain - 4, Target));  // late
    hits.push_back(make_hit(4, Target - 1, Target));  // before the window
    hits.push_back(make_hit(3, Target + 1, Target + 3));  // age 2, in the window
    hits.push_back(make_hit(2, Target + Window, Target + Window));  // after the window
    hits.push_back(make_hit(0, Target + 1, Target + 1));
  endtask

  // EVENT MODEL
  function automatic logic [7:0] crc8(input logic [31:0] words[$]);
    logic [7:0] crc;
    logic feedback;
    crc = '0;
    foreach (words[i]) begin
      for (int b = 31; b >= 0; b--) begin
        feedback = crc[7] ^ words[i][b];
        crc = {crc[6:0], 1'b0};
        if (feedback) crc ^= 8'h1D;
      end
    end
    return crc;
  endfunction

  // Header, hit words in group and arrival order, and trailer of the event
  function automatic void expected_event(input int number, output logic [31:0] words[$]);
    logic [31:0] covered[$];
    logic [31:0] w;
    int count;
    words = {};
    w = {2'b01, 2'b00, 16'(number), 12'(Target)};  // BX equals the crossing in the first orbit
    words.push_back(w);
    count = 0;
    for (int g = 0; g < NumGroups; g++) begin
      foreach (hits[i]) begin
        if (hits[i].group == g && hits[i].stamp >= Target && hits[i].stamp < Target + Window &&
            hits[i].send - hits[i].stamp <= Drain && hits[i].offered) begin
          w = {
            2'b10, 3'(g), hits[i].column, hits[i].row, hits[i].tot, 2'(hits[i].stamp - Target), 9'b0
          };
          words.push_back(w);
          count++;
        end
      end
    end
    covered = words;
    words.push_back({2'b11, 10'(count), 6'b000000, 6'b000000, crc8(covered)});
  endfunction

  // DRIVERS AND MONITOR
  // Inputs change at the falling edge and the DUT samples them at the next
  // rising edge. The marker runs from time zero.
  int pll_cyc = 0;
  int strobes = 0;
  logic [31:0] seen[$];
  int header_crossing = -1;
  int crossing = -1;  // counted from the ts changes
  bit started = 1'b0;
  logic [TsW-1:0] last_ts = '1;
  logic [NumGroups-1:0] ready_q = '0;

  always @(negedge clk) begin
    // Crossing number: ts leaves 511 in the first slot and steps at cycle 0
    if (!rst_n) begin
      started  = 1'b0;
      crossing = -1;
    end else if (ts != last_ts) begin
      crossing = started ? crossing + 1 : 0;
      started  = 1'b1;
    end
    last_ts = ts;

    // Output words of this strobe
    if (rst_n && out_strobe) begin
      strobes++;
      for (int j = 0; j < NumOutLinks; j++) begin
        if (out_data[j] != Idle) begin
          seen.push_back(out_data[j]);
          if (out_data[j][31:30] == 2'b01 && header_crossing < 0) header_crossing = crossing;
        end
      end
    end

    // Drain: an offer ends at the edge that takes it, then the next one
    for (int g = 0; g < NumGroups; g++) begin
      if (hit_valid[g] && ready_q[g]) hit_valid[g] = 1'b0;
      if (!hits_on || !rst_n) hit_valid[g] = 1'b0;
      if (hits_on && crossing >= 0 && !hit_valid[g]) begin
        foreach (hits[i]) begin
          if (hits[i].group == g && hits[i].send == crossing && !hits[i].offered) begin
            hit_valid[g] = 1'b1;
            hit_data[g] = {TsW'(hits[i].stamp), hits[i].column, hits[i].row, hits[i].tot};
            hits[i].offered = 1'b1;
            break;
          end
        end
      end
    end
    ready_q   = hit_ready;

    // Fast command: stable in cycles 3 to 7, arbitrary before
    bx_marker = pll_cyc == 0;
    if (pll_cyc >= 3) fcmd = (trigger_on && crossing == TriggerCrossing) ? CodeTrigger : 8'h00;
    else fcmd = 8'($urandom());
    pll_cyc = (pll_cyc + 1) % SlotCycles;
  end

  // TESTBENCH ASSERTIONS
  // At the rising edge pll_cyc already names the next cycle.
  a_strobe_in_cycle_0 :
  assert property (@(posedge clk) disable iff (!rst_n) out_strobe |-> pll_cyc == 1);
  a_data_with_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(out_data) |-> out_strobe);
  a_no_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !busy);
  a_no_sda :
  assert property (@(posedge clk) disable iff (!monitor_on) !sda_oe);

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_crossing(int x);
    int guard = 0;
    while (crossing != x && guard < 10000) begin
      cycles(SlotCycles);
      guard++;
    end
    if (crossing != x) fail($sformatf("crossing %0d not reached", x));
  endtask

  task automatic check_event(string pass);
    logic [31:0] words[$];
    expected_event(0, words);
    if (seen.size() != words.size())
      fail($sformatf("%s: %0d words on the links, expected %0d", pass, seen.size(), words.size()));
    foreach (words[i]) begin
      if (i < seen.size() && seen[i] !== words[i])
        fail($sformatf("%s: word %0d is %h, expected %h", pass, i, seen[i], words[i]));
    end
    if (header_crossing < 0 || header_crossing > TriggerCrossing + 3)
      fail($sformatf(
           "%s: header in crossing %0d, trigger in %0d", pass, header_crossing, TriggerCrossing));
    $display("%s: %0d words, header in crossing %0d", pass, seen.size(), header_crossing);
  endtask

  // The flops start from random values, so the reset is asserted with an
  // edge and the monitors start once it has reached every flop.
  initial begin
    #0.1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    monitor_on = 1'b1;
  end

  initial begin
    // The CRC examples of the specification
    if (crc8('{32'h4000_0FFF}) !== 8'hF3) fail("CRC of the example header");

    // First pass, cut by a reset once the hits are stored
    plan_hits();
    cycles(5);
    rst_n   = 1'b1;
    hits_on = 1'b1;
    wait_crossing(Target + 40);
    if (strobes < Target) fail("out_strobe not running");
    cycles($urandom_range(SlotCycles - 1));
    rst_n   = 1'b0;
    hits_on = 1'b0;
    cycles(7);
    if (ts !== '1 || out_strobe || hit_ready !== '0) fail("outputs in reset");
    seen = {};

    // Second pass through the trigger
    plan_hits();
    rst_n = 1'b1;
    hits_on = 1'b1;
    trigger_on = 1'b1;
    wait_crossing(TriggerCrossing + 12);
    check_event("after reset");

    if (errors == 0) $display("tb_sl_px_smoke: PASS");
    else $display("tb_sl_px_smoke: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #2ms;
    $display("FAIL timeout");
    $display("tb_sl_px_smoke: FAIL");
    $finish;
  end

endmodule
