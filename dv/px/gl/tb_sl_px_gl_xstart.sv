// Gate-level start of sl_px_top from unknown state, with known outputs from the reset on.
`timescale 1ns / 100fs
module tb_sl_px_gl_xstart;

  localparam int SlotCycles = 8;
  localparam int MarkerPhase = 3;
  localparam int ResetLow = 24;
  localparam int Crossings = 64;
  localparam int TsModulus = 512;
  localparam logic [7:0] FcmdIdle = 8'h00;
  localparam logic [7:0] FcmdTrigger = 8'h4B;
  localparam logic [31:0] IdleWord = 32'h2AAAAAAA;

  logic clk = 1'b0;
  logic rst_n;
  logic bx_marker;
  logic [7:0] fcmd;
  wire [8:0] ts;
  logic [7:0] hit_valid;
  logic [8*25-1:0] hit_data;
  wire [7:0] hit_ready;
  wire [4*32-1:0] out_data;
  wire out_strobe;
  wire busy;
  logic scl_i;
  logic sda_i;
  wire sda_oe;
  logic [2:0] i2c_addr;

  sl_px_top u_dut (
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
      .scl_i     (scl_i),
      .sda_i     (sda_i),
      .sda_oe    (sda_oe),
      .i2c_addr  (i2c_addr)
  );

  always #1.5625 clk = ~clk;

  // TRIGGERS
  // At the reset latency of 400 every window lies before the start, so each
  // trigger gives a NO_DATA event.
  function automatic logic triggered(longint crossing);
    return crossing == 30 || crossing == 44 || crossing == 45 || crossing == 52;
  endfunction

  // STIMULUS AND CHECKS
  // Outputs are checked and inputs changed at the falling edge. The first
  // marker after the release comes 5 cycles after rst_n rises.
  int errors = 0;
  int checked = 0;
  int strobes = 0;
  int events = 0;
  longint release_cycle;
  longint first_slot;
  longint end_cycle;

  initial begin
    release_cycle = ResetLow;
    while ((release_cycle + 5) % SlotCycles != MarkerPhase) release_cycle++;
    first_slot = release_cycle + 5 + SlotCycles;
    end_cycle = first_slot + Crossings * SlotCycles;

    rst_n = 1'b1;
    bx_marker = 1'b0;
    fcmd = FcmdIdle;
    hit_valid = '0;
    hit_data = '0;
    scl_i = 1'b1;
    sda_i = 1'b1;
    i2c_addr = 3'd5;

    // Flops hold X until the reset reaches them
    #0.25;
    if (!$isunknown({out_strobe, busy, ts, hit_ready, sda_oe})) begin
      $display("outputs known before reset (out_strobe %b busy %b ts %h hit_ready %h sda_oe %b)",
               out_strobe, busy, ts, hit_ready, sda_oe);
      errors++;
    end
    #0.25 rst_n = 1'b0;

    for (longint cycle = 0; cycle < end_cycle; cycle++) begin
      longint t;
      longint crossing;
      longint slot_cycle;
      logic [8:0] ts_expected;
      logic [1+8+8+1+4*32:0] watched;

      @(negedge clk);
      t = cycle - first_slot;
      crossing = t >= 0 ? t / SlotCycles : -1;
      slot_cycle = t >= 0 ? t % SlotCycles : -1;

      // Icarus 13 calls a concatenation of known nets unknown, so the
      // outputs are copied to a variable before the check.
      watched = {out_strobe, busy, ts, hit_ready, sda_oe, out_data};
      if (cycle > 1) begin
        checked++;
        if ($isunknown(watched)) begin
          $display("cycle %0d (crossing %0d cycle %0d): unknown output (out_strobe %b busy %b ts %b hit_ready %b sda_oe %b out_data %h)",
                   cycle, crossing, slot_cycle, out_strobe, busy, ts, hit_ready, sda_oe, out_data);
          errors++;
        end
      end

      // Reset and the crossings before the first slot
      if (cycle > 1 && t < 0) begin
        if (out_strobe !== 1'b0 || busy !== 1'b0 || hit_ready !== '0 || sda_oe !== 1'b0 ||
            ts !== 9'(TsModulus - 1) || out_data !== '0) begin
          $display("cycle %0d: outputs not idle before the first slot (out_strobe %b busy %b ts %0d hit_ready %h sda_oe %b)",
                   cycle, out_strobe, busy, ts, hit_ready, sda_oe);
          errors++;
        end
      end

      // Running
      if (t >= 0) begin
        ts_expected = t == 0 ? 9'(TsModulus - 1) : 9'(crossing % TsModulus);
        if (ts !== ts_expected) begin
          $display("crossing %0d cycle %0d: ts %0d, expected %0d", crossing, slot_cycle, ts,
                   ts_expected);
          errors++;
        end
        if (out_strobe !== (slot_cycle == 0 && crossing >= 1)) begin
          $display("crossing %0d cycle %0d: out_strobe %b", crossing, slot_cycle, out_strobe);
          errors++;
        end
        if (t >= 2 && hit_ready !== 8'hFF) begin
          $display("crossing %0d cycle %0d: hit_ready %h with every lane empty", crossing,
                   slot_cycle, hit_ready);
          errors++;
        end
        if (busy !== 1'b0 || sda_oe !== 1'b0) begin
          $display("crossing %0d cycle %0d: busy %b sda_oe %b with an empty queue and an idle bus",
                   crossing, slot_cycle, busy, sda_oe);
          errors++;
        end
        if (out_strobe === 1'b1) begin
          strobes++;
          for (int link = 0; link < 4; link++) begin
            if (out_data[32*link+:32] !== IdleWord) begin
              events++;
              $display("crossing %0d link %0d: word %h", crossing, link, out_data[32*link+:32]);
            end
          end
        end
      end

      // Inputs, taken at the next rising edge
      rst_n = cycle >= release_cycle;
      bx_marker = cycle % SlotCycles == MarkerPhase;
      fcmd = FcmdIdle;
      if (t >= 0 && slot_cycle >= 3 && triggered(crossing)) fcmd = FcmdTrigger;
    end

    $display("%0d cycles checked over %0d crossings, %0d strobes, %0d event words, %0d errors",
             checked, Crossings, strobes, events, errors);
    if (errors == 0 && strobes == Crossings - 1 && events > 0) $display("tb_sl_px_gl_xstart: PASS");
    else $display("tb_sl_px_gl_xstart: FAIL");
    $finish;
  end

endmodule
