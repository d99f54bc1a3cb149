// Self-checking test of the pixel slow control through its I2C pins.
`timescale 1ns / 1ps
module tb_sl_px_slow;
  import sl_px_pkg::*;

  localparam realtime ClkHalf = 1.5625;
  localparam realtime ClkPeriod = 2 * ClkHalf;
  localparam logic [2:0] Strap = 3'b011;
  localparam logic [3:0] AddrHigh = 4'b0101;
  localparam int unsigned DriveLimit = 40;  // cycles from the SCL fall to an SDA change
  localparam realtime SpikeWidth = 16 * ClkPeriod;  // below the 18-cycle filter
  localparam int unsigned Counters = 45;

  typedef enum int {
    KindUnmapped,
    KindRo,
    KindWo,
    KindShadow
  } kind_e;

  int errors = 0;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [2:0] rst_sync;
  logic rst_vote;

  always #(ClkHalf) clk = ~clk;

  sl_rst_gen u_rst_gen (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_no     (rst_sync),
      .rst_vote_no(rst_vote)
  );

  // DUT
  logic scl_drv = 1'b1;
  logic sda_drv = 1'b1;
  logic scl_spike = 1'b0;
  logic sda_spike = 1'b0;
  logic scl_pin;
  logic sda_pin;
  logic sda_oe;
  sl_px_evt_t evt_tb = '0;
  sl_px_evt_t evt_dut;
  logic [CounterW-1:0] discard_hits = '0;
  logic [CounterW-1:0] discard_entries = '0;
  logic running = 1'b0;
  logic busy = 1'b0;
  logic [LevelW-1:0] queue_level = '0;
  logic [BxW-1:0] bx = '0;
  logic [OrbitW-1:0] orbit = '0;
  logic [EventW-1:0] event_count = '0;
  sl_px_rcfg_t [2:0] rcfg;
  logic cfg_refused = 1'b0;
  logic skip_lost = 1'b0;
  logic lost_count = 1'b0;
  sl_px_rcfg_t rcfg_shadow;

  assign scl_pin = scl_drv ^ scl_spike;
  assign sda_pin = (sda_drv && !sda_oe) ^ sda_spike;

  sl_px_slow_ctrl #(
      .CFG      (SL_PX_CFG),
      .reg_req_t(sl_prim_pkg::sl_reg_req_t),
      .reg_rsp_t(sl_prim_pkg::sl_reg_rsp_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_sync),
      .rst_vote_ni      (rst_vote),
      .scl_i            (scl_pin),
      .sda_i            (sda_pin),
      .i2c_addr_i       (Strap),
      .evt_i            (evt_tb | evt_dut),
      .discard_hits_i   (discard_hits),
      .discard_entries_i(discard_entries),
      .running_i        (running),
      .busy_i           (busy),
      .queue_level_i    (queue_level),
      .bx_i             (bx),
      .orbit_i          (orbit),
      .event_count_i    (event_count),
      .rcfg_i           (rcfg),
      .cfg_refused_i    (cfg_refused),
      .skip_lost_i      (skip_lost),
      .lost_count_i     (lost_count),
      .sda_oe_o         (sda_oe),
      .rcfg_shadow_o    (rcfg_shadow),
      .evt_o            (evt_dut)
  );

  // REFERENCE MODEL
  logic [7:0] m_shadow[logic [15:0]];
  logic [7:0] m_error;
  logic [11:8] m_cap_bx;
  logic [23:8] m_cap_orbit;
  logic [15:8] m_cap_event;
  logic [7:0] m_cap_count[Counters];
  logic [15:0] m_count[Counters];
  int exp_clears;

  function automatic kind_e kind_of(input logic [15:0] a);
    if (a inside {16'h0000, 16'h0001, 16'h0003, 16'h0005}) return KindRo;
    if (a == 16'h0002) return KindWo;
    if (a inside {[16'h0010 : 16'h0014], [16'h0016 : 16'h0018], 16'h001A, 16'h001B}) begin
      return KindShadow;
    end
    if (a inside {[16'h0040 : 16'h0044], [16'h0046 : 16'h0048], [16'h0050 : 16'h0054],
                  [16'h0056 : 16'h0058], 16'h005A, 16'h005B}) begin
      return KindRo;
    end
    if (a inside {[16'h0300 : 16'h0300 + 2 * Counters - 1]}) return KindRo;
    return KindUnmapped;
  endfunction

  // Implemented bits of a configuration byte
  function automatic logic [7:0] config_mask(input logic [15:0] a);
    case (a)
      16'h0011: return 8'h01;
      16'h0012: return 8'h07;
      16'h0013: return 8'h1F;
      16'h0017: return 8'h03;
      16'h0018: return 8'h3F;
      16'h001B: return 8'h0F;
      default:  return 8'hFF;
    endcase
  endfunction

  // Reset column of the register map
  function automatic logic [7:0] shadow_reset(input logic [15:0] a);
    case (a)
      16'h0010: return 8'h90;  // 400
      16'h0011: return 8'h01;
      16'h0012: return 8'd2;
      16'h0013: return 8'd16;
      16'h0014: return 8'hFF;
      16'h0016: return 8'hFF;  // 1023
      16'h0017: return 8'h03;
      16'h0018: return 8'd24;
      16'h001A: return 8'hEC;  // 3564
      16'h001B: return 8'h0D;
      default:  return 8'h00;
    endcase
  endfunction

  function automatic sl_px_rcfg_t vote_rcfg();
    return (rcfg[0] & rcfg[1]) | (rcfg[1] & rcfg[2]) | (rcfg[0] & rcfg[2]);
  endfunction

  // Byte of a configuration set at its shadow address
  function automatic logic [7:0] config_byte(input sl_px_rcfg_t c, input logic [15:0] a);
    case (a)
      16'h0010: return c.latency[7:0];
      16'h0011: return 8'(c.latency[8]);
      16'h0012: return 8'(c.window);
      16'h0013: return 8'(c.drain);
      16'h0014: return c.group_mask;
      16'h0016: return c.size_limit[7:0];
      16'h0017: return 8'(c.size_limit[9:8]);
      16'h0018: return 8'(c.busy_level);
      16'h001A: return c.orbit_len[7:0];
      16'h001B: return 8'(c.orbit_len[11:8]);
      default:  return 8'h00;
    endcase
  endfunction

  function automatic sl_px_rcfg_t model_shadow();
    sl_px_rcfg_t c;
    c.latency = {m_shadow[16'h0011][0], m_shadow[16'h0010]};
    c.window = m_shadow[16'h0012][2:0];
    c.drain = m_shadow[16'h0013][4:0];
    c.group_mask = m_shadow[16'h0014];
    c.size_limit = {m_shadow[16'h0017][1:0], m_shadow[16'h0016]};
    c.busy_level = m_shadow[16'h0018][5:0];
    c.orbit_len = {m_shadow[16'h001B][3:0], m_shadow[16'h001A]};
    return c;
  endfunction

  task automatic model_reset();
    for (int a = 'h10; a <= 'h1B; a++) begin
      if (kind_of(16'(a)) == KindShadow) m_shadow[16'(a)] = shadow_reset(16'(a));
    end
    m_error = '0;
    m_cap_bx = '0;
    m_cap_orbit = '0;
    m_cap_event = '0;
    for (int i = 0; i < Counters; i++) m_cap_count[i] = '0;
  endtask

  function automatic logic [7:0] model_read(input logic [15:0] a);
    int i;
    case (kind_of(
        a
    ))
      KindUnmapped: begin
        m_error[7] = 1'b1;
        return 8'h00;
      end
      KindWo: return 8'h00;
      KindShadow: return m_shadow[a];
      default: ;
    endcase
    case (a)
      16'h0000: return 8'h50;
      16'h0001: return 8'h01;
      16'h0003: return {6'b0, busy, running};
      16'h0005: return m_error;
      16'h0040: begin
        m_cap_bx = bx[11:8];
        return bx[7:0];
      end
      16'h0041: return 8'(m_cap_bx);
      16'h0042: begin
        m_cap_orbit = orbit[23:8];
        return orbit[7:0];
      end
      16'h0043: return m_cap_orbit[15:8];
      16'h0044: return m_cap_orbit[23:16];
      16'h0046: begin
        m_cap_event = event_count[15:8];
        return event_count[7:0];
      end
      16'h0047: return m_cap_event;
      16'h0048: return 8'(queue_level);
      default:  ;
    endcase
    if (a inside {[16'h0050 : 16'h005B]}) return config_byte(vote_rcfg(), a - 16'h0040);
    i = int'(a - 16'h0300) / 2;
    if (!a[0]) begin
      m_cap_count[i] = m_count[i][15:8];
      return m_count[i][7:0];
    end
    return m_cap_count[i];
  endfunction

  task automatic model_write(input logic [15:0] a, input logic [7:0] d);
    case (kind_of(
        a
    ))
      KindUnmapped, KindRo: m_error[7] = 1'b1;
      KindShadow: m_shadow[a] = d & config_mask(a);
      default: begin
        if (d[2]) m_error = '0;
        if (d[1]) exp_clears++;
      end
    endcase
  endtask

  task automatic fail(input string msg);
    $display("FAIL %0t ns: %s", $realtime, msg);
    errors++;
  endtask

  task automatic check_outputs(input string where);
    if (rcfg_shadow !== model_shadow()) begin
      fail($sformatf("%s: rcfg_shadow_o %p, expected %p", where, rcfg_shadow, model_shadow()));
    end
  endtask

  // COUNTER MODEL
  // The clear strobe is taken from the register file only to place the
  // clear in time. The rule that a clear beats an event is the model's own.
  int clears_seen = 0;

  function automatic logic [15:0] add_sat(input logic [15:0] a, input logic [15:0] b);
    return 17'(a) + 17'(b) > 17'h0FFFF ? 16'hFFFF : a + b;
  endfunction

  always @(posedge clk) begin
    if ($countones(rst_sync) < 2) begin
      for (int i = 0; i < Counters; i++) m_count[i] <= '0;
    end else if (dut.u_regfile.clear_counters_o) begin
      for (int i = 0; i < Counters; i++) m_count[i] <= '0;
      clears_seen <= clears_seen + 1;
    end else begin
      for (int i = 0; i < 43; i++) begin
        if (evt_tb[i] || evt_dut[i]) m_count[i] <= add_sat(m_count[i], 16'd1);
      end
      m_count[43] <= add_sat(m_count[43], discard_hits);
      m_count[44] <= add_sat(m_count[44], discard_entries);
    end
    // The sticky bits follow the voted inputs, never the counter events
    if ($countones(rst_sync) >= 2 && skip_lost) m_error[1] = 1'b1;
    if ($countones(rst_sync) >= 2 && lost_count) m_error[2] = 1'b1;
  end

  // Counter value in the cycle its lower byte is fetched
  int watch_index = 0;
  logic [15:0] watch_value;
  always @(posedge clk) begin
    if (dut.u_regfile.req_i.valid && !dut.u_regfile.req_i.write &&
        dut.u_regfile.req_i.addr == 16'(16'h0300 + 2 * watch_index))
      watch_value <= m_count[watch_index];
  end

  // OUTPUT MONITORS
  realtime last_scl_fall = 0;
  logic expect_quiet = 1'b0;
  logic monitor_on = 1'b0;
  logic upsets_planted = 1'b0;

  always @(negedge scl_drv) last_scl_fall = $realtime;

  always @(sda_oe) begin
    if (rst_n && rst_sync == 3'b111) begin
      if (scl_drv) fail("target changed SDA while SCL was high");
      if ($realtime - last_scl_fall > DriveLimit * ClkPeriod) begin
        fail($sformatf("target changed SDA %0.1f ns after the SCL fall", $realtime - last_scl_fall
             ));
      end
    end
    if (sda_oe && expect_quiet) fail("target pulled SDA in a transfer it must ignore");
  end

  // The monitors start once the reset has reached every flop, because the
  // flops start from random values.
  initial begin
    #0.1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    monitor_on = 1'b1;
  end

  always @(posedge clk) begin
    if (monitor_on) begin
      if (!rst_n && sda_oe) fail("target pulled SDA while in reset");
      if (rst_sync == 3'b111 && evt_dut !== '0 && !upsets_planted) begin
        fail("slow control reported a mismatch");
      end
    end
  end

  // TESTBENCH ASSERTIONS
  a_shadow_stable :
  assert property (@(posedge clk) disable iff (rst_sync != 3'b111)
    !dut.u_regfile.req_i.valid |=> $stable(
      rcfg_shadow
  ));
  a_sda_in_reset :
  assert property (@(posedge clk) disable iff (!monitor_on) !rst_vote |=> !sda_oe);

  // I2C CONTROLLER
  realtime t_low = 500;
  realtime t_high = 500;
  realtime t_setup = 50;
  logic spikes = 1'b0;

  typedef enum int {
    CornerEither,
    CornerHold,
    CornerSetup
  } corner_e;

  corner_e corner = CornerEither;

  task automatic spike_scl();
    scl_spike = 1'b1;
    #(SpikeWidth);
    scl_spike = 1'b0;
  endtask

  task automatic spike_sda();
    sda_spike = 1'b1;
    #(SpikeWidth);
    sda_spike = 1'b0;
  endtask

  // One SCL period from a falling edge. SDA is set with zero hold or with
  // the minimum setup, the two corners of the timing.
  task automatic bus_bit(input logic drive, input logic value, output logic sampled);
    realtime lead;
    realtime spent;
    lead  = $urandom_range(1) ? 0 : t_low - t_setup;
    if (corner == CornerHold) lead = 0;
    if (corner == CornerSetup) lead = t_low - t_setup;
    spent = 0;
    if (lead == 0 && drive) sda_drv = value;
    if (spikes) begin
      #(150);
      spike_scl();
      spike_sda();
      spent = 150 + 2 * SpikeWidth;
    end
    if (lead > 0) begin
      #(lead - spent);
      if (drive) sda_drv = value;
      spent = lead;
    end
    #(t_low - spent);
    sampled = sda_pin;
    scl_drv = 1'b1;
    if (spikes) begin
      #(t_high / 2 - SpikeWidth);
      if ($urandom_range(1)) spike_scl();
      else spike_sda();
      #(t_high / 2);
    end else begin
      #(t_high);
    end
    scl_drv = 1'b0;
  endtask

  task automatic bus_start();
    if (!scl_drv) begin
      #(t_low / 2);
      sda_drv = 1'b1;
      #(t_low / 2);
      scl_drv = 1'b1;
      #(t_high);
    end
    sda_drv = 1'b0;
    #(t_high);
    scl_drv = 1'b0;
  endtask

  task automatic bus_stop();
    #(t_low / 2);
    sda_drv = 1'b0;
    #(t_low / 2);
    scl_drv = 1'b1;
    #(t_high);
    sda_drv = 1'b1;
    #(t_low);
  endtask

  task automatic bus_send(input logic [7:0] data, output logic ack);
    logic unused;
    logic sampled;
    for (int b = 7; b >= 0; b--) bus_bit(1'b1, data[b], unused);
    bus_bit(1'b1, 1'b1, sampled);
    ack = !sampled;
  endtask

  task automatic bus_receive(input logic last, output logic [7:0] data);
    logic unused;
    sda_drv = 1'b1;
    for (int b = 7; b >= 0; b--) bus_bit(1'b0, 1'b0, data[b]);
    bus_bit(1'b1, last, unused);
  endtask

  function automatic logic [7:0] device(input logic read);
    return {AddrHigh, Strap, read};
  endfunction

  task automatic expect_ack(input logic ack, input string what);
    if (!ack) fail({"NACK on ", what});
  endtask

  task automatic bus_pointer(input logic [15:0] addr);
    logic ack;
    bus_start();
    bus_send(device(1'b0), ack);
    expect_ack(ack, "device address");
    bus_send(addr[15:8], ack);
    expect_ack(ack, "register address high byte");
    bus_send(addr[7:0], ack);
    expect_ack(ack, "register address low byte");
  endtask

  task automatic bus_write(input logic [15:0] addr, input logic [7:0] data[$]);
    logic ack;
    bus_pointer(addr);
    foreach (data[i]) begin
      bus_send(data[i], ack);
      expect_ack(ack, $sformatf("data byte for %h", addr + 16'(i)));
      model_write(addr + 16'(i), data[i]);
    end
    bus_stop();
  endtask

  // Read transfer from the current pointer, checked against the model
  task automatic bus_read(input logic [15:0] addr, input int count, input logic stop);
    logic ack;
    logic [7:0] data;
    logic [7:0] expected;
    bus_start();
    bus_send(device(1'b1), ack);
    expect_ack(ack, "device address for read");
    for (int i = 0; i < count; i++) begin
      expected = model_read(addr + 16'(i));
      bus_receive(i == count - 1, data);
      if (data !== expected) begin
        fail($sformatf("read %h returned %h, expected %h", addr + 16'(i), data, expected));
      end
    end
    if (stop) bus_stop();
  endtask

  // SYNCHRONIZER UPSETS
  // One flip in the synchronizer or SDA skew stages of one pin chain after
  // every SCL fall or controller SDA change, in the cycles where it moves
  // that chain's edge.
  logic upset_scl = 1'b0;
  logic upset_sda = 1'b0;
  int sync_upsets = 0;

  task automatic flip_sync(input int chain, input int line);
    case (chain)
      0: dut.u_i2c.g_chain[0].u_sync.sync_q[line] = !dut.u_i2c.g_chain[0].u_sync.sync_q[line];
      1: dut.u_i2c.g_chain[1].u_sync.sync_q[line] = !dut.u_i2c.g_chain[1].u_sync.sync_q[line];
      default: dut.u_i2c.g_chain[2].u_sync.sync_q[line] = !dut.u_i2c.g_chain[2].u_sync.sync_q[line];
    endcase
    sync_upsets++;
  endtask

  task automatic flip_skew(input int chain, input int stage);
    case (chain)
      0: begin
        dut.u_i2c.g_chain[0].u_sda_filter.g_skew.skew_q[stage] =
            !dut.u_i2c.g_chain[0].u_sda_filter.g_skew.skew_q[stage];
      end
      1: begin
        dut.u_i2c.g_chain[1].u_sda_filter.g_skew.skew_q[stage] =
            !dut.u_i2c.g_chain[1].u_sda_filter.g_skew.skew_q[stage];
      end
      default: begin
        dut.u_i2c.g_chain[2].u_sda_filter.g_skew.skew_q[stage] =
            !dut.u_i2c.g_chain[2].u_sda_filter.g_skew.skew_q[stage];
      end
    endcase
    sync_upsets++;
  endtask

  always @(negedge scl_drv) begin
    if (upset_scl) begin
      repeat ($urandom_range(1, 6)) @(posedge clk);
      #0.1;
      flip_sync($urandom_range(2), 1);
    end
  end

  always @(sda_drv) begin
    if (upset_sda) begin
      repeat ($urandom_range(14, 20)) @(posedge clk);
      #0.1;
      if ($urandom_range(1)) flip_sync($urandom_range(2), 0);
      else flip_skew($urandom_range(2), $urandom_range(1));
    end
  end

  // BUS PROCESS
  // Every transfer runs in this one process and the tasks below only hand it
  // a request, so that Verilator builds the bit-level tasks once.
  typedef enum int {
    BusStart,
    BusStop,
    BusBit,
    BusSend,
    BusReceive,
    BusPointer,
    BusWrite,
    BusRead
  } bus_op_e;

  bus_op_e bus_op;
  logic bus_busy = 1'b0;
  logic [15:0] bus_addr;
  logic [7:0] bus_bytes[$];
  int bus_count;
  logic bus_flag;  // drive, last or stop
  logic bus_value;
  logic bus_sampled;
  logic bus_ack;
  logic [7:0] bus_data;

  initial begin
    forever begin
      wait (bus_busy);
      case (bus_op)
        BusStart: bus_start();
        BusStop: bus_stop();
        BusBit: bus_bit(bus_flag, bus_value, bus_sampled);
        BusSend: bus_send(bus_bytes[0], bus_ack);
        BusReceive: bus_receive(bus_flag, bus_data);
        BusPointer: bus_pointer(bus_addr);
        BusWrite: bus_write(bus_addr, bus_bytes);
        BusRead: bus_read(bus_addr, bus_count, bus_flag);
        default: ;
      endcase
      bus_busy = 1'b0;
    end
  end

  task automatic bus_request(input bus_op_e op);
    bus_op   = op;
    bus_busy = 1'b1;
    wait (!bus_busy);
  endtask

  // TRANSFER TASKS
  task automatic clock_bit(input logic drive, input logic value, output logic sampled);
    bus_flag  = drive;
    bus_value = value;
    bus_request(BusBit);
    sampled = bus_sampled;
  endtask

  task automatic i2c_start();
    bus_request(BusStart);
  endtask

  task automatic i2c_stop();
    bus_request(BusStop);
  endtask

  task automatic i2c_send(input logic [7:0] data, output logic ack);
    bus_bytes = '{data};
    bus_request(BusSend);
    ack = bus_ack;
  endtask

  task automatic i2c_receive(input logic last, output logic [7:0] data);
    bus_flag = last;
    bus_request(BusReceive);
    data = bus_data;
  endtask

  task automatic set_pointer(input logic [15:0] addr);
    bus_addr = addr;
    bus_request(BusPointer);
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [7:0] data[$]);
    bus_addr  = addr;
    bus_bytes = data;
    bus_request(BusWrite);
  endtask

  task automatic reg_write1(input logic [15:0] addr, input logic [7:0] data);
    reg_write(addr, '{data});
  endtask

  task automatic read_current(input logic [15:0] addr, input int count, input logic stop);
    bus_addr  = addr;
    bus_count = count;
    bus_flag  = stop;
    bus_request(BusRead);
  endtask

  task automatic reg_check(input logic [15:0] addr, input int count);
    set_pointer(addr);
    read_current(addr, count, 1'b1);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic check_clears(input string where);
    if (clears_seen != exp_clears)
      fail($sformatf("%s: counter clears %0d, expected %0d", where, clears_seen, exp_clears));
  endtask

  task automatic clear_errors();
    reg_write1(16'h0002, 8'h04);
    reg_check(16'h0005, 1);
  endtask

  function automatic sl_px_rcfg_t random_rcfg();
    return sl_px_rcfg_t'({$urandom(), $urandom()});
  endfunction

  task automatic reset_inputs();
    running = 1'b0;
    busy = 1'b0;
    queue_level = '0;
    bx = '0;
    orbit = '0;
    event_count = '0;
    for (int k = 0; k < 3; k++) rcfg[k] = RcfgReset;
    cfg_refused = 1'b0;
    evt_tb = '0;
    discard_hits = '0;
    discard_entries = '0;
  endtask

  // Every mapped register, in bursts without unmapped holes
  task automatic check_all_registers();
    reg_check(16'h0000, 4);
    reg_check(16'h0005, 1);
    reg_check(16'h0010, 5);
    reg_check(16'h0016, 3);
    reg_check(16'h001A, 2);
    reg_check(16'h0040, 5);
    reg_check(16'h0046, 3);
    reg_check(16'h0050, 5);
    reg_check(16'h0056, 3);
    reg_check(16'h005A, 2);
    reg_check(16'h0300, 2 * Counters);
  endtask

  // TESTS
  task automatic test_first_cycle();
    logic ack;
    logic [7:0] data;
    rst_n = 1'b0;
    wait_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    i2c_start();
    i2c_send(device(1'b1), ack);
    expect_ack(ack, "device address right after reset");
    i2c_receive(1'b1, data);
    if (data !== 8'h50) fail($sformatf("ID right after reset read %h", data));
    i2c_stop();
  endtask

  task automatic test_reset_values();
    check_outputs("reset");
    check_all_registers();
    check_clears("reset values");
  endtask

  // Bursts over the holes write the mapped bytes and flag the holes
  task automatic test_shadow();
    logic [7:0] data[$];
    for (int round = 0; round < 4; round++) begin
      data = {};
      for (int a = 'h10; a <= 'h1B; a++) data.push_back(8'($urandom()));
      reg_write(16'h0010, data);
      check_outputs("shadow burst");
      reg_check(16'h0010, 5);
      reg_check(16'h0016, 3);
      reg_check(16'h001A, 2);
      reg_check(16'h0005, 1);
      clear_errors();
    end
    reg_write(16'h0012, '{8'hFF, 8'hFF});
    reg_write1(16'h0017, 8'hFF);
    check_outputs("shadow single bytes");
    reg_check(16'h0010, 5);
    reg_check(16'h0016, 3);
  endtask

  // Active values are the vote of the three copies
  task automatic test_active();
    for (int round = 0; round < 4; round++) begin
      rcfg[0] = random_rcfg();
      rcfg[1] = random_rcfg();
      rcfg[2] = round % 2 == 0 ? rcfg[0] : random_rcfg();
      reg_check(16'h0050, 5);
      reg_check(16'h0056, 3);
      reg_check(16'h005A, 2);
      // The upper bytes of active values are not captured
      reg_check(16'h0051, 1);
      reg_check(16'h005B, 1);
    end
    reg_check(16'h0005, 1);
  endtask

  // The upper bytes come from the capture of the lower byte, also when the
  // value changes between the two fetches
  task automatic test_live_atomic();
    bx = 12'h9FF;
    orbit = 24'hA1_B2FF;
    event_count = 16'h37FF;
    reg_check(16'h0040, 5);
    reg_check(16'h0046, 2);
    for (int round = 0; round < 3; round++) begin
      bx = BxW'($urandom());
      orbit = OrbitW'($urandom());
      event_count = EventW'($urandom());
      fork
        reg_check(16'h0040, 5);
        begin
          @(posedge clk iff dut.u_regfile.req_i.valid && dut.u_regfile.req_i.addr == 16'h0042);
          // After the model has taken the lower byte, before the next fetch
          repeat (1000) @(posedge clk);
          bx = bx + 12'h100;
          orbit = orbit + 24'h01_0101;
        end
      join
      fork
        reg_check(16'h0046, 2);
        begin
          @(posedge clk iff dut.u_regfile.req_i.valid && dut.u_regfile.req_i.addr == 16'h0046);
          repeat (1000) @(posedge clk);
          event_count = event_count + 16'h0101;
        end
      join
    end
    // Upper bytes alone give the last capture
    bx = 12'h123;
    orbit = 24'h45_6789;
    event_count = 16'hABCD;
    reg_check(16'h0041, 1);
    reg_check(16'h0043, 2);
    reg_check(16'h0047, 2);
    reg_check(16'h0005, 1);
  endtask

  task automatic test_status();
    for (int round = 0; round < 4; round++) begin
      running = 1'($urandom());
      busy = 1'($urandom());
      queue_level = LevelW'($urandom_range(0, 32));
      reg_check(16'h0003, 1);
      reg_check(16'h0048, 1);
    end
    // Sticky error bits
    @(negedge clk);
    cfg_refused = 1'b1;
    m_error[0]  = 1'b1;
    @(negedge clk);
    cfg_refused = 1'b0;
    reg_check(16'h0005, 1);
    @(negedge clk);
    skip_lost = 1'b1;
    @(negedge clk);
    skip_lost = 1'b0;
    reg_check(16'h0005, 1);
    clear_errors();
    // The counter event of a lost trigger alone sets no error bit
    @(negedge clk);
    evt_tb[EvSkipLost] = 1'b1;
    @(negedge clk);
    evt_tb[EvSkipLost] = 1'b0;
    reg_check(16'h0005, 1);
    @(negedge clk);
    lost_count = 1'b1;
    @(negedge clk);
    lost_count = 1'b0;
    reg_check(16'h0005, 1);
    clear_errors();
    // A refusal in the cycle of CLEAR_ERRORS stays set
    fork
      reg_write1(16'h0002, 8'h04);
      begin
        @(posedge clk iff dut.u_regfile.req_i.valid && dut.u_regfile.req_i.write);
        #0.1;
        cfg_refused = 1'b1;
        @(posedge clk);
        #0.1;
        cfg_refused = 1'b0;
      end
    join
    m_error[0] = 1'b1;
    reg_check(16'h0005, 1);
    clear_errors();
  endtask

  task automatic test_unmapped();
    reg_check(16'h0004, 1);
    reg_check(16'h0005, 1);
    clear_errors();
    reg_check(16'h0015, 1);
    reg_check(16'h0019, 1);
    reg_check(16'h001C, 4);
    reg_check(16'h0045, 1);
    reg_check(16'h0049, 7);
    reg_check(16'h0055, 1);
    reg_check(16'h0059, 1);
    reg_check(16'h005C, 1);
    reg_check(16'h0100, 1);
    reg_check(16'h0310 + 2 * Counters, 1);
    reg_check(16'h035A, 2);
    reg_check(16'hFFFF, 1);
    reg_check(16'h0005, 1);
    clear_errors();
    // Writes to read-only and unmapped registers change nothing
    reg_write(16'h0000, '{8'h12, 8'h34});
    reg_write1(16'h0003, 8'hFF);
    reg_write1(16'h0005, 8'h00);
    reg_check(16'h0005, 1);
    clear_errors();
    reg_write1(16'h0040, 8'h77);
    reg_write(16'h0050, '{8'h00, 8'h00, 8'h00});
    reg_write1(16'h0301, 8'h55);
    reg_write(16'h0015, '{8'hAA});
    reg_write1(16'h0500, 8'hAA);
    check_outputs("writes to read-only registers");
    reg_check(16'h0000, 4);
    reg_check(16'h0050, 5);
    reg_check(16'h0010, 5);
    reg_check(16'h0005, 1);
    clear_errors();
    // CONTROL reads as zero without an error
    reg_check(16'h0002, 1);
    reg_check(16'h0005, 1);
  endtask

  task automatic test_counters();
    int pulses[Counters];
    for (int i = 0; i < 43; i++) pulses[i] = $urandom_range(0, 300);
    for (int c = 0; c < 300; c++) begin
      @(negedge clk);
      for (int i = 0; i < 43; i++) evt_tb[i] = c < pulses[i] && i != EvTmrSlow;
      discard_hits = c % 7 == 0 ? CounterW'($urandom_range(0, 600)) : '0;
      discard_entries = c % 11 == 0 ? CounterW'($urandom_range(0, 40)) : '0;
    end
    @(negedge clk);
    evt_tb = '0;
    discard_hits = '0;
    discard_entries = '0;
    reg_check(16'h0300, 2 * Counters);
    // Saturation, then a clear while every event is active
    @(negedge clk);
    evt_tb = '1;
    evt_tb[EvTmrSlow] = 1'b0;
    discard_hits = 16'h1234;
    discard_entries = 16'h0040;
    wait_cycles(70000);
    reg_check(16'h0300, 2 * Counters);
    set_pointer(16'h0002);
    fork
      begin
        logic ack;
        i2c_send(8'h02, ack);
        model_write(16'h0002, 8'h02);
        i2c_stop();
      end
      begin
        @(posedge dut.u_regfile.clear_counters_o);
        repeat (5) @(negedge clk);
        evt_tb = '0;
        discard_hits = '0;
        discard_entries = '0;
      end
    join
    wait_cycles(2);
    reg_check(16'h0300, 2 * Counters);
    check_clears("counters");
    // A clear with the events held on reads zero right after
    @(negedge clk);
    evt_tb[5] = 1'b1;
    discard_hits = 16'd3;
    fork
      reg_write1(16'h0002, 8'h02);
      begin
        @(posedge clk iff dut.u_regfile.clear_counters_o);
        #0.1;
        if (dut.u_counters.count_o[5] !== '0 || dut.u_counters.count_o[43] !== '0)
          fail("an event in the cycle of the clear was counted");
        evt_tb = '0;
        discard_hits = '0;
      end
    join
    reg_check(16'h030A, 2);
    reg_check(16'h0356, 2);
  endtask

  // A 16-bit read while the counter runs, with carries into the upper byte
  // during the transfer
  task automatic test_atomic_read();
    logic ack;
    logic [7:0] low;
    logic [7:0] high;
    watch_index = 44;
    reg_write1(16'h0002, 8'h02);
    @(negedge clk);
    discard_entries = 16'd2;
    wait_cycles(200);
    set_pointer(16'h0358);
    i2c_start();
    i2c_send(device(1'b1), ack);
    expect_ack(ack, "device address for counter read");
    i2c_receive(1'b0, low);
    i2c_receive(1'b1, high);
    i2c_stop();
    @(negedge clk);
    discard_entries = '0;
    if ({high, low} !== watch_value)
      fail($sformatf("counter read %h%h, held %h when fetched", high, low, watch_value));
    if (m_count[44] - watch_value < 16'd2048) fail("atomic read saw no carry");
    m_cap_count[44] = high;
    wait_cycles(2);
    reg_write1(16'h0002, 8'h02);
    wait_cycles(2);
    reg_check(16'h0358, 2);
  endtask

  // A pulse on synchronizer 0, then an upset in one copy zero to five
  // cycles later. Every upset must be counted in the cycle after it.
  task automatic test_upsets();
    localparam int unsigned UpsetBit = EvPhaseError * CounterW;
    reg_write1(16'h0002, 8'h02);
    upsets_planted = 1'b1;
    for (int d = 0; d < 6; d++) begin
      @(negedge clk);
      u_rst_gen.g_sync[0].u_sync.sync_q[1] = 1'b0;
      #0.1;
      if (dut.u_release.u_armed.g_copy[0].copy_q !== 2'b00)
        fail("synchronizer 0 pulse did not reach copy 0");
      repeat (d) @(negedge clk);
      case (d % 3)
        0: dut.u_counters.u_count.g_copy[1].copy_q[UpsetBit] = 1'b1;
        1: dut.u_regfile.u_shadow.g_copy[2].copy_q[3] = !dut.u_regfile.u_shadow.g_copy[2].copy_q[3];
        default: dut.u_regfile.u_error.u_flags.g_copy[0].copy_q[4] = 1'b1;
      endcase
      @(negedge clk);
      if (evt_dut[EvTmrSlow] !== 1'b1) begin
        fail($sformatf("upset %0d cycles after a synchronizer 0 pulse not counted", d));
      end
      wait_cycles(10);
    end
    upsets_planted = 1'b0;
    check_outputs("upsets");
    reg_check(16'h0005, 1);
    reg_check(16'h0300, 2 * Counters);
  endtask

  // A controller with zero data hold and one with the minimum setup, each
  // with a synchronizer flip at every edge
  task automatic test_sync_upsets();
    logic [7:0] data[$];
    for (int pass = 0; pass < 2; pass++) begin
      data = {};
      for (int i = 0; i < 4; i++) data.push_back(8'($urandom()));
      corner = pass == 0 ? CornerHold : CornerSetup;
      upset_scl = pass == 0;
      upset_sda = pass == 1;
      reg_write(16'h0010, data);
      reg_check(16'h0010, 4);
      upset_scl = 1'b0;
      upset_sda = 1'b0;
      wait_cycles(30);
    end
    corner = CornerEither;
    if (sync_upsets < 100) fail($sformatf("only %0d synchronizer upsets planted", sync_upsets));
    check_outputs("synchronizer upsets");
  endtask

  task automatic test_wrong_address();
    logic ack;
    expect_quiet = 1'b1;
    i2c_start();
    i2c_send({AddrHigh, ~Strap, 1'b0}, ack);
    if (ack) fail("another strap address acknowledged");
    i2c_send(8'h00, ack);
    i2c_send(8'h10, ack);
    i2c_send(8'h1F, ack);
    i2c_stop();
    i2c_start();
    i2c_send(8'h00, ack);
    if (ack) fail("general call acknowledged");
    i2c_send(8'h55, ack);
    i2c_stop();
    i2c_start();
    i2c_send({4'b0110, Strap, 1'b1}, ack);
    if (ack) fail("the autoencoder's upper address bits acknowledged");
    i2c_stop();
    expect_quiet = 1'b0;
    reg_check(16'h0010, 1);
  endtask

  task automatic test_spikes();
    logic [7:0] data[$];
    spikes = 1'b1;
    data   = {};
    for (int i = 0; i < 5; i++) data.push_back(8'($urandom()));
    reg_write(16'h0010, data);
    reg_check(16'h0010, 5);
    spikes = 1'b0;
    check_outputs("spikes");
  endtask

  task automatic test_abandon();
    logic unused;
    logic ack;
    logic [7:0] data;
    // STOP after four bits of a data byte
    set_pointer(16'h0014);
    for (int b = 7; b >= 4; b--) clock_bit(1'b1, 1'($urandom()), unused);
    i2c_stop();
    read_current(16'h0014, 1, 1'b1);
    // Repeated START after three bits of a data byte
    set_pointer(16'h0013);
    for (int b = 7; b >= 5; b--) clock_bit(1'b1, 1'b1, unused);
    i2c_start();
    i2c_send(device(1'b1), ack);
    expect_ack(ack, "device address after abandoned byte");
    i2c_receive(1'b1, data);
    if (data !== model_read(16'h0013)) fail("DRAIN changed by an abandoned byte");
    i2c_stop();
    check_outputs("abandoned bytes");
  endtask

  task automatic test_reset_in_transfer();
    logic [7:0] data[$];
    logic ack;
    data = {};
    for (int i = 0; i < 6; i++) data.push_back(8'($urandom()));
    evt_tb[7] = 1'b1;
    set_pointer(16'h0016);
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          i2c_send(data[i], ack);
          if (i < 1) begin
            expect_ack(ack, "byte before reset");
            model_write(16'(16'h0016 + i), data[i]);
          end else if (ack) begin
            fail("byte acknowledged across reset");
          end
        end
      end
      begin
        // Assert in the second byte and release in a low phase of the fifth
        #(1.5 * 9 * (t_low + t_high));
        rst_n = 1'b0;
        #(3 * 9 * (t_low + t_high) - 0.5 * t_low);
        rst_n = 1'b1;
      end
    join
    i2c_stop();
    evt_tb = '0;
    model_reset();
    check_outputs("after reset");
    check_all_registers();
  endtask

  task automatic test_standard_mode();
    t_low   = 4700;
    t_high  = 4000;
    t_setup = 250;
    reg_write1(16'h0018, 8'hA5);
    reg_check(16'h0018, 1);
    t_low   = 500;
    t_high  = 500;
    t_setup = 50;
    check_outputs("standard mode");
  endtask

  initial begin
    reset_inputs();
    model_reset();
    exp_clears = 0;

    test_first_cycle();
    test_reset_values();
    test_shadow();
    test_active();
    test_live_atomic();
    test_status();
    test_unmapped();
    test_wrong_address();
    test_counters();
    test_atomic_read();
    test_upsets();
    test_spikes();
    test_sync_upsets();
    test_abandon();
    test_standard_mode();
    test_reset_in_transfer();
    check_clears("end");

    if (errors == 0) $display("tb_sl_px_slow: PASS");
    else $display("tb_sl_px_slow: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(80ms);
    $display("FAIL timeout");
    $display("tb_sl_px_slow: FAIL");
    $finish;
  end

endmodule
