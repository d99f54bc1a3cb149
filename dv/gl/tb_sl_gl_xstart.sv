// Gate-level start of sl_top from unknown state, with known outputs after reset.
`timescale 1ns / 1ps
module tb_sl_gl_xstart;

  localparam int SlotCycles = 11;
  localparam int MarkerPhase = 5;
  localparam int ResetLow = 40;
  localparam int Crossings = 60;
  localparam int InitCycles = 512;
  localparam int AfterInit = 10 * SlotCycles;
  localparam int StatusLsb = 168;
  localparam int StatusW = 12;

  logic clk = 1'b0;
  logic rst_n;
  logic bx_marker;
  logic [12*32-1:0] link_data;
  logic [11:0] link_valid;
  logic [7:0] fcmd;
  logic scl_i;
  logic sda_i;
  logic [2:0] i2c_addr;
  wire [6*32-1:0] out_data;
  wire out_strobe;
  wire sda_oe;
  logic [2:0][2:0] engine_state;

  sl_top u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .bx_marker (bx_marker),
      .link_data (link_data),
      .link_valid(link_valid),
      .fcmd      (fcmd),
      .out_data  (out_data),
      .out_strobe(out_strobe),
      .scl_i     (scl_i),
      .sda_i     (sda_i),
      .sda_oe    (sda_oe),
      .i2c_addr  (i2c_addr)
  );

  always #1.135 clk = ~clk;

  // SRAM initialization
  // The loader engine state is bits 66:64 of its triplicated register, with
  // EngInit encoded as zero. The nets keep their RTL names in the netlist.
  assign engine_state[0] = {
    u_dut.\u_store.u_loader.u_eng.g_copy[0].copy_q[66] ,
    u_dut.\u_store.u_loader.u_eng.g_copy[0].copy_q[65] ,
    u_dut.\u_store.u_loader.u_eng.g_copy[0].copy_q[64]
  };
  assign engine_state[1] = {
    u_dut.\u_store.u_loader.u_eng.g_copy[1].copy_q[66] ,
    u_dut.\u_store.u_loader.u_eng.g_copy[1].copy_q[65] ,
    u_dut.\u_store.u_loader.u_eng.g_copy[1].copy_q[64]
  };
  assign engine_state[2] = {
    u_dut.\u_store.u_loader.u_eng.g_copy[2].copy_q[66] ,
    u_dut.\u_store.u_loader.u_eng.g_copy[2].copy_q[65] ,
    u_dut.\u_store.u_loader.u_eng.g_copy[2].copy_q[64]
  };

  // STIMULUS AND CHECKS
  // Outputs are checked and inputs changed at the falling edge.
  int errors = 0;
  int checked = 0;
  int strobes = 0;
  longint release_cycle;
  longint first_slot;
  longint end_cycle;
  longint init_end = -1;
  int checked_after_init = 0;

  initial begin
    release_cycle = ResetLow;
    while (release_cycle % SlotCycles != MarkerPhase) release_cycle++;
    first_slot = release_cycle + 2 * SlotCycles;
    end_cycle = first_slot + Crossings * SlotCycles;

    rst_n = 1'b1;
    bx_marker = 1'b0;
    link_data = '0;
    link_valid = '0;
    fcmd = 8'h00;
    scl_i = 1'b1;
    sda_i = 1'b1;
    i2c_addr = 3'd0;

    // Flops hold X until the reset reaches them
    #0.25;
    if (out_strobe !== 1'bx || sda_oe !== 1'bx) begin
      $display("outputs known before reset (out_strobe %b sda_oe %b)", out_strobe, sda_oe);
      errors++;
    end
    #0.25 rst_n = 1'b0;

    for (longint cycle = 0; cycle < end_cycle; cycle++) begin
      longint t;
      longint crossing;
      longint slot_cycle;
      logic strobe_expected;
      logic [StatusW+1:0] watched;

      @(negedge clk);
      t = cycle - first_slot;
      crossing = t >= 0 ? t / SlotCycles : -1;
      slot_cycle = t >= 0 ? t % SlotCycles : -1;

      // Reset
      if (cycle < release_cycle && cycle > 1) begin
        if (out_strobe !== 1'b0 || sda_oe !== 1'b0 || out_data !== '0) begin
          $display("cycle %0d: outputs not idle in reset (out_strobe %b sda_oe %b status %b)",
                   cycle, out_strobe, sda_oe, out_data[StatusLsb+:StatusW]);
          errors++;
        end
      end

      // SRAM initialization
      if (init_end < 0 && cycle > release_cycle && !$isunknown(
              engine_state
          ) && engine_state[0] != 0 && engine_state[1] != 0 && engine_state[2] != 0) begin
        init_end = cycle;
        $display("crossing %0d cycle %0d: SRAM initialization ended, %0d cycles after the release",
                 crossing, slot_cycle, init_end - release_cycle);
        if (init_end - release_cycle < InitCycles || init_end - release_cycle > InitCycles + 16) begin
          $display("the initialization took %0d cycles, expected %0d", init_end - release_cycle,
                   InitCycles);
          errors++;
        end
      end

      // Running
      if (t >= 0) begin
        strobe_expected = slot_cycle == 0 && crossing >= 1;
        checked++;
        if (init_end >= 0) checked_after_init++;
        // Icarus 13 calls a concatenation of known nets unknown, so the
        // outputs are copied to a variable before the check.
        watched = {out_strobe, sda_oe, out_data[StatusLsb+:StatusW]};
        if ($isunknown(watched)) begin
          $display("crossing %0d cycle %0d: unknown output (out_strobe %b sda_oe %b status %b)",
                   crossing, slot_cycle, out_strobe, sda_oe, out_data[StatusLsb+:StatusW]);
          errors++;
        end else if (out_strobe !== strobe_expected) begin
          $display("crossing %0d cycle %0d: out_strobe %b, expected %b", crossing, slot_cycle,
                   out_strobe, strobe_expected);
          errors++;
        end else if (sda_oe !== 1'b0) begin
          $display("crossing %0d cycle %0d: sda_oe asserted with the bus idle", crossing,
                   slot_cycle);
          errors++;
        end
        if (out_strobe === 1'b1) begin
          strobes++;
          if (strobes <= 3 || crossing == Crossings - 1)
            $display("crossing %0d: frame status %03h", crossing, out_data[StatusLsb+:StatusW]);
        end
      end

      // Inputs, taken at the next rising edge
      rst_n = cycle >= release_cycle;
      bx_marker = cycle % SlotCycles == MarkerPhase;
    end

    $display(
        "%0d cycles checked over %0d crossings, %0d of them after the initialization, %0d frames, %0d errors",
        checked, Crossings, checked_after_init, strobes, errors);
    if (init_end < 0) $display("the SRAM initialization did not end");
    if (errors == 0 && strobes == Crossings - 1 && checked_after_init >= AfterInit)
      $display("tb_sl_gl_xstart: PASS");
    else $display("tb_sl_gl_xstart: FAIL");
    $finish;
  end

endmodule
