// Self-checking test of the slow-control unit through its I2C pins.
`timescale 1ns / 1ps
module tb_sl_slow;
  import sl_pkg::*;

  // PAYLOAD TYPES
  typedef sl_types#(SL_CFG)::fcfg_t fcfg_t;

  localparam realtime ClkHalf = 1.136;
  localparam realtime ClkPeriod = 2 * ClkHalf;
  localparam int unsigned Lanes = SL_CFG.num_links;
  localparam logic [2:0] Strap = 3'b101;
  localparam int unsigned DriveLimit = 40;  // cycles from the SCL fall to an SDA change
  localparam realtime SpikeWidth = 22.5 * ClkPeriod;

  typedef enum int {
    KindUnmapped,
    KindRo,
    KindWo,
    KindRw,
    KindShadow,
    KindWindow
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
  sl_evt_t evt_tb = '0;
  sl_evt_t evt_dut;
  sl_lane_status_t [Lanes-1:0] lane_status = '0;
  sl_commit_e commit_state = CommitIdle;
  logic [2:0] pending = '0;
  logic [1:0] commit_err = '0;
  logic loaded = 1'b0;
  logic set_id = 1'b0;
  logic running = 1'b0;
  logic [BxW-1:0] bx = '0;
  logic [OrbitW-1:0] orbit = '0;
  sl_tcfg_t [2:0] tcfg;
  sl_store_sts_t store_sts = '0;
  sl_wrsp_t wrsp = '0;
  fcfg_t fcfg;
  sl_tcfg_t tcfg_shadow;
  logic [2:0] commit_req;
  logic [Lanes-1:0] lane_enable;
  logic [Lanes-1:0] lane_realign;
  sl_wreq_t wreq;

  assign scl_pin = scl_drv ^ scl_spike;
  assign sda_pin = (sda_drv && !sda_oe) ^ sda_spike;

  sl_slow_ctrl #(
      .CFG      (SL_CFG),
      .reg_req_t(sl_reg_req_t),
      .reg_rsp_t(sl_reg_rsp_t),
      .wreq_t   (sl_wreq_t),
      .wrsp_t   (sl_wrsp_t)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_sync),
      .rst_vote_ni   (rst_vote),
      .scl_i         (scl_pin),
      .sda_i         (sda_pin),
      .i2c_addr_i    (Strap),
      .evt_i         (evt_tb | evt_dut),
      .lane_status_i (lane_status),
      .commit_i      (commit_state),
      .pending_i     (pending),
      .commit_err_i  (commit_err),
      .loaded_i      (loaded),
      .set_id_i      (set_id),
      .running_i     (running),
      .bx_i          (bx),
      .orbit_i       (orbit),
      .tcfg_i        (tcfg),
      .store_sts_i   (store_sts),
      .wrsp_i        (wrsp),
      .sda_oe_o      (sda_oe),
      .fcfg_o        (fcfg),
      .tcfg_shadow_o (tcfg_shadow),
      .commit_req_o  (commit_req),
      .lane_enable_o (lane_enable),
      .lane_realign_o(lane_realign),
      .wreq_o        (wreq),
      .evt_o         (evt_dut)
  );

  // REFERENCE MODEL
  logic [7:0] m_shadow[logic [15:0]];
  logic [7:0] m_error;
  logic [Lanes-1:0] m_lane_enable;
  logic [WordW-1:0] m_wdata;
  logic [SramAw-1:0] m_waddr;
  logic [7:0] m_wstatus;
  logic [BxW-1:8] m_cap_bx;
  logic [OrbitW-1:8] m_cap_orbit;
  logic [BxW-1:8] m_cap_orbit_len;
  logic [7:0] m_cap_count[NumEvents];
  logic [CounterW-1:0] m_count[NumEvents];
  int exp_commits;
  int exp_realigns;
  logic [Lanes-1:0] exp_realign_bits;
  int exp_clears;
  logic store_cmd_write;
  int store_expected = 0;

  function automatic kind_e kind_of(input logic [15:0] a);
    if (a inside {16'h0000, 16'h0001, [16'h0003 : 16'h0005]}) return KindRo;
    if (a inside {16'h0002, 16'h0102, 16'h0103}) return KindWo;
    if (a inside {[16'h0010 : 16'h0016], 16'h0018, 16'h0019, [16'h0020 : 16'h008F]}) begin
      return KindShadow;
    end
    if (a inside {16'h0100, 16'h0101}) return KindRw;
    if (a inside {[16'h0110 : 16'h011B], [16'h0120 : 16'h012B], [16'h0130 : 16'h013B],
                  [16'h0140 : 16'h0144], [16'h0148 : 16'h014B], 16'h020B,
                  [16'h0300 : 16'h0327]}) begin
      return KindRo;
    end
    if (a inside {[16'h0200 : 16'h020A]}) return KindWindow;
    return KindUnmapped;
  endfunction

  // Implemented bits of a shadow byte
  function automatic logic [7:0] shadow_mask(input logic [15:0] a);
    if (a == 16'h0010) return 8'h1F;
    if (a inside {16'h0011, 16'h0013, 16'h0014, 16'h0015, 16'h0016}) return 8'h0F;
    if (a inside {[16'h0070 : 16'h008F]} && a[0]) return 8'h01;
    return 8'hFF;
  endfunction

  function automatic logic [7:0] shadow_reset(input logic [15:0] a);
    case (a)
      16'h0010: return 8'd16;
      16'h0011: return 8'd8;
      16'h0012: return 8'hEC;  // 3564
      16'h0013: return 8'h0D;
      16'h0014: return 8'd8;
      16'h0018, 16'h0019: return 8'hFF;
      default: return 8'h00;
    endcase
  endfunction

  function automatic logic vote(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  function automatic sl_tcfg_t active_tcfg();
    return (tcfg[0] & tcfg[1]) | (tcfg[1] & tcfg[2]) | (tcfg[0] & tcfg[2]);
  endfunction

  task automatic model_reset();
    for (int a = 'h10; a <= 'h8F; a++) begin
      if (kind_of(16'(a)) == KindShadow) m_shadow[16'(a)] = shadow_reset(16'(a));
    end
    m_error = '0;
    m_lane_enable = '1;
    m_wdata = '0;
    m_waddr = '0;
    m_wstatus = '0;
    m_cap_bx = '0;
    m_cap_orbit = '0;
    m_cap_orbit_len = '0;
    for (int i = 0; i < NumEvents; i++) m_cap_count[i] = '0;
  endtask

  function automatic logic [15:0] shadow16(input logic [15:0] a);
    return {m_shadow[a+1], m_shadow[a]};
  endfunction

  function automatic logic [7:0] model_read(input logic [15:0] a);
    sl_tcfg_t act;
    int l;
    int i;
    act = active_tcfg();
    case (kind_of(
        a
    ))
      KindUnmapped: begin
        m_error[7] = 1'b1;
        return 8'h00;
      end
      KindShadow: return m_shadow[a];
      default: ;
    endcase
    case (a)
      16'h0000: return 8'h53;
      16'h0001: return 8'h01;
      16'h0003:
      return {
        2'b00,
        vote(store_sts.init_done),
        set_id,
        vote(store_sts.active_bank),
        running,
        loaded,
        vote(pending)
      };
      16'h0004: return 8'(commit_state);
      16'h0005: return m_error;
      16'h0100: return m_lane_enable[7:0];
      16'h0101: return 8'(m_lane_enable[Lanes-1:8]);
      16'h0140: begin
        m_cap_bx = bx[BxW-1:8];
        return bx[7:0];
      end
      16'h0141: return 8'(m_cap_bx);
      16'h0142: begin
        m_cap_orbit = orbit[OrbitW-1:8];
        return orbit[7:0];
      end
      16'h0143: return m_cap_orbit[15:8];
      16'h0144: return m_cap_orbit[23:16];
      16'h0148: return 8'(act.latency);
      16'h0149: return 8'(act.align);
      16'h014A: begin
        m_cap_orbit_len = act.orbit_len[BxW-1:8];
        return act.orbit_len[7:0];
      end
      16'h014B: return 8'(m_cap_orbit_len);
      16'h0208: return m_waddr[7:0];
      16'h0209: return 8'(m_waddr[8]);
      16'h020B: return m_wstatus;
      default: ;
    endcase
    if (a inside {[16'h0110 : 16'h011B]}) begin
      l = int'(a - 16'h0110);
      return {lane_status[l].delay, 2'b00, lane_status[l].refused, lane_status[l].locked};
    end
    if (a inside {[16'h0120 : 16'h012B]}) return 8'(lane_status[a-16'h0120].rotation);
    if (a inside {[16'h0130 : 16'h013B]}) return 8'(lane_status[a-16'h0130].strobe_cycle);
    if (a inside {[16'h0200 : 16'h0207]}) return m_wdata[8*(a-16'h0200)+:8];
    if (a inside {[16'h0300 : 16'h0327]}) begin
      i = int'(a - 16'h0300) / 2;
      if (!a[0]) begin
        m_cap_count[i] = m_count[i][15:8];
        return m_count[i][7:0];
      end
      return m_cap_count[i];
    end
    return 8'h00;  // write-only
  endfunction

  task automatic model_write(input logic [15:0] a, input logic [7:0] d);
    kind_e kind;
    sl_tcfg_t shadow_t;
    logic busy;
    logic latency_bad;
    logic orbit_bad;
    kind = kind_of(a);
    if (kind inside {KindUnmapped, KindRo}) begin
      m_error[7] = 1'b1;
      return;
    end
    if (kind inside {KindShadow, KindWindow} && vote(pending)) begin
      m_error[0] = 1'b1;
      return;
    end
    case (kind)
      KindShadow: m_shadow[a] = d & shadow_mask(a);
      KindWindow: begin
        if (!m_wstatus[0]) begin
          if (a inside {[16'h0200 : 16'h0207]}) m_wdata[8*(a-16'h0200)+:8] = d;
          if (a == 16'h0208) m_waddr[7:0] = d;
          if (a == 16'h0209) m_waddr[8] = d[0];
          if (a == 16'h020A && d inside {8'h01, 8'h02}) begin
            m_wstatus = 8'h01;
            store_cmd_write = d == 8'h01;
            store_expected++;
          end
        end
      end
      default: ;
    endcase
    case (a)
      16'h0002: begin
        if (d[2]) m_error = '0;
        if (d[1]) exp_clears++;
        if (d[0]) begin
          busy = vote(pending);
          shadow_t.latency = m_shadow[16'h0010][4:0];
          shadow_t.align = m_shadow[16'h0011][3:0];
          shadow_t.orbit_len = {m_shadow[16'h0013][3:0], m_shadow[16'h0012]};
          latency_bad = shadow_t.latency < 8 || shadow_t.latency > 16 || shadow_t.align < 1
              || shadow_t.align > 15 || 32'(shadow_t.align) + 5 > 32'(shadow_t.latency);
          orbit_bad = shadow_t.orbit_len < 64;
          m_error[1] |= busy;
          m_error[2] |= latency_bad;
          m_error[3] |= orbit_bad;
          if (!busy && !latency_bad && !orbit_bad) exp_commits++;
        end
      end
      16'h0100: m_lane_enable[7:0] = d;
      16'h0101: m_lane_enable[Lanes-1:8] = d[Lanes-9:0];
      16'h0102, 16'h0103: begin
        if (a == 16'h0102) exp_realign_bits |= Lanes'(d);
        else exp_realign_bits |= Lanes'({d[Lanes-9:0], 8'h00});
        if ((a == 16'h0102 && d != 0) || (a == 16'h0103 && d[Lanes-9:0] != 0)) begin
          exp_realigns++;
        end
      end
      default:  ;
    endcase
  endtask

  function automatic fcfg_t model_fcfg();
    fcfg_t f;
    f.norm_scale  = m_shadow[16'h0014][3:0];
    f.conv_shift  = m_shadow[16'h0015][3:0];
    f.dense_shift = m_shadow[16'h0016][3:0];
    f.threshold   = shadow16(16'h0018);
    for (int i = 0; i < NumConv; i++) f.conv_bias[i] = shadow16(16'(16'h0020 + 2 * i));
    for (int g = 0; g < NumLatent; g++) begin
      f.dense_bias[g] = shadow16(16'(16'h0050 + 2 * g));
      f.latent_ref[g] = 9'(shadow16(16'(16'h0070 + 2 * g)));
    end
    return f;
  endfunction

  function automatic sl_tcfg_t model_tcfg();
    sl_tcfg_t t;
    t.latency = m_shadow[16'h0010][4:0];
    t.align = m_shadow[16'h0011][3:0];
    t.orbit_len = {m_shadow[16'h0013][3:0], m_shadow[16'h0012]};
    return t;
  endfunction

  task automatic fail(input string msg);
    $display("FAIL %0t ns: %s", $realtime, msg);
    errors++;
  endtask

  task automatic check_outputs(input string where);
    if (fcfg !== model_fcfg()) fail({where, ": fcfg_o differs from the shadow registers"});
    if (tcfg_shadow !== model_tcfg()) fail({where, ": tcfg_shadow_o differs"});
    if (lane_enable !== m_lane_enable) begin
      fail($sformatf("%s: lane_enable_o %h, expected %h", where, lane_enable, m_lane_enable));
    end
  endtask

  // COUNTER MODEL
  // The clear strobe is taken from the register file only to place the
  // clear in time. The rule that a clear beats an event is the model's own.
  int clears_seen = 0;

  // One synchronizer alone resets only its own copies, which the vote restores
  always @(posedge clk) begin
    if ($countones(rst_sync) < 2) begin
      for (int i = 0; i < NumEvents; i++) m_count[i] <= '0;
    end else if (dut.u_regfile.clear_counters_o) begin
      for (int i = 0; i < NumEvents; i++) m_count[i] <= '0;
      clears_seen <= clears_seen + 1;
    end else begin
      for (int i = 0; i < NumEvents; i++) begin
        if ((evt_tb[i] || evt_dut[i]) && m_count[i] != 16'hFFFF) m_count[i] <= m_count[i] + 1'b1;
      end
    end
  end

  // Counter history for the atomic read
  logic [CounterW-1:0] watch_hist[$];
  int watch_index = 0;
  logic watching = 1'b0;
  always @(posedge clk) if (watching) watch_hist.push_back(m_count[watch_index]);

  // WEIGHT STORE MODEL
  logic [WordW-1:0] store_mem[logic [SramAw-1:0]];
  logic [1:0] store_flags[logic [SramAw-1:0]];  // {double, single} reported on read
  logic store_bank = 1'b0;  // active bank
  int store_served = 0;
  logic store_busy = 1'b0;
  int store_wait;
  sl_wreq_t store_req;

  assign store_sts.active_bank = {3{store_bank}};

  always @(posedge clk) begin
    wrsp <= '0;
    if (!rst_n) begin
      store_busy <= 1'b0;
    end else if (store_busy) begin
      if (wreq !== store_req) fail("wreq_o changed or dropped before done");
      if (store_wait == 1) begin
        if (store_req.write !== store_cmd_write || store_req.addr !== m_waddr
            || (store_req.write && store_req.wdata !== m_wdata)) begin
          fail($sformatf("wreq_o %p does not match WCMD, WADDR and WDATA", store_req));
        end
      end
      if (store_wait > 0) begin
        store_wait <= store_wait - 1;
      end else begin
        store_busy <= 1'b0;
        store_served <= store_served + 1;
        wrsp.done <= 1'b1;
        if (store_req.write) begin
          wrsp.refused <= store_req.addr[8] == store_bank;
          if (store_req.addr[8] == store_bank) begin
            m_error[5] = 1'b1;
            m_wstatus  = 8'b0000_0110;
          end else begin
            store_mem[store_req.addr] = store_req.wdata;
            m_wstatus = 8'b0000_0010;
          end
        end else begin
          wrsp.rdata <= store_mem.exists(store_req.addr) ? store_mem[store_req.addr] : '0;
          wrsp.single_err <= store_flags.exists(store_req.addr) && store_flags[store_req.addr][0];
          wrsp.double_err <= store_flags.exists(store_req.addr) && store_flags[store_req.addr][1];
          m_wdata = store_mem.exists(store_req.addr) ? store_mem[store_req.addr] : '0;
          m_wstatus = {
            3'b000, store_flags.exists(store_req.addr) ? store_flags[store_req.addr] : 2'b00, 3'b010
          };
        end
      end
    end else if (wreq.valid && !wrsp.done) begin
      // Answer after the acknowledge of the WCMD byte, when the model knows
      // the command.
      store_busy <= 1'b1;
      store_req  <= wreq;
      store_wait <= $urandom_range(400, 430);
    end
  end

  // OUTPUT MONITORS
  realtime last_scl_fall = 0;
  logic expect_quiet = 1'b0;
  int commits_seen = 0;
  int realigns_seen = 0;
  logic [Lanes-1:0] realign_bits_seen = '0;
  logic [2:0] commit_req_q = '0;
  logic [Lanes-1:0] lane_realign_q = '0;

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
  logic monitor_on = 1'b0;
  logic upsets_planted = 1'b0;
  initial begin
    #0.1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    monitor_on = 1'b1;
  end

  always @(posedge clk) begin
    if (!monitor_on) begin
      commit_req_q   <= '0;
      lane_realign_q <= '0;
    end else begin
      if (!rst_n && sda_oe) fail("target pulled SDA while in reset");
      if (rst_sync == 3'b111 && evt_dut !== '0 && !upsets_planted) begin
        fail("slow control reported a mismatch");
      end
      commit_req_q   <= commit_req;
      lane_realign_q <= lane_realign;
      if (commit_req !== 3'b000) begin
        if (commit_req !== 3'b111) fail("commit request copies differ");
        if (commit_req_q !== 3'b000) fail("commit request longer than one cycle");
        commits_seen <= commits_seen + 1;
      end
      if (lane_realign !== '0) begin
        if (lane_realign_q !== '0) fail("lane realign longer than one cycle");
        realigns_seen <= realigns_seen + 1;
        realign_bits_seen <= realign_bits_seen | lane_realign;
      end
    end
  end

  // I2C CONTROLLER
  realtime t_low = 500;
  realtime t_high = 260;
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
    return {4'b0110, Strap, read};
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
      repeat ($urandom_range(19, 26)) @(posedge clk);
      #0.1;
      if ($urandom_range(1)) flip_sync($urandom_range(2), 0);
      else flip_skew($urandom_range(2), $urandom_range(1));
    end
  end

  // BUS PROCESS
  // Every transfer runs in this one process and the tasks below only hand it
  // a request. Verilator copies a task into each of its callers, and calling
  // the bit-level tasks from every test made about 30 MB of C++.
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

  task automatic check_counts(input string where);
    if (commits_seen != exp_commits) begin
      fail($sformatf("%s: %0d commit requests, expected %0d", where, commits_seen, exp_commits));
    end
    if (realigns_seen != exp_realigns || realign_bits_seen != exp_realign_bits) begin
      fail($sformatf(
           "%s: realign pulses %0d bits %h, expected %0d bits %h",
           where,
           realigns_seen,
           realign_bits_seen,
           exp_realigns,
           exp_realign_bits
           ));
    end
    if (clears_seen != exp_clears)
      fail($sformatf("%s: counter clears %0d, expected %0d", where, clears_seen, exp_clears));
    if (store_served != store_expected)
      fail($sformatf("%s: %0d window accesses, expected %0d", where, store_served, store_expected));
  endtask

  task automatic randomize_status();
    for (int l = 0; l < Lanes; l++) lane_status[l] = sl_lane_status_t'($urandom());
    commit_state = sl_commit_e'($urandom_range(5));
    loaded = 1'($urandom());
    set_id = 1'($urandom());
    running = 1'($urandom());
    store_bank = 1'($urandom());
    store_sts.init_done = 3'($urandom());
    bx = BxW'($urandom());
    orbit = OrbitW'($urandom());
    tcfg[0] = sl_tcfg_t'($urandom());
    tcfg[1] = sl_tcfg_t'($urandom());
    tcfg[2] = $urandom_range(1) ? tcfg[0] : tcfg[1];
  endtask

  task automatic reset_inputs();
    lane_status = '0;
    commit_state = CommitIdle;
    pending = '0;
    loaded = 1'b0;
    set_id = 1'b0;
    running = 1'b0;
    store_sts.init_done = '0;
    bx = '0;
    orbit = '0;
    for (int k = 0; k < 3; k++) tcfg[k] = '{latency: 5'd16, align: 4'd8, orbit_len: 12'd3564};
    evt_tb = '0;
  endtask

  task automatic clear_errors();
    reg_write1(16'h0002, 8'h04);
    reg_check(16'h0005, 1);
  endtask

  // Every mapped register, grouped into bursts without unmapped holes
  task automatic check_all_registers();
    reg_check(16'h0000, 6);
    reg_check(16'h0010, 7);
    reg_check(16'h0018, 2);
    reg_check(16'h0020, 112);
    reg_check(16'h0100, 4);
    reg_check(16'h0110, Lanes);
    reg_check(16'h0120, Lanes);
    reg_check(16'h0130, Lanes);
    reg_check(16'h0140, 5);
    reg_check(16'h0148, 4);
    reg_check(16'h0200, 12);
    reg_check(16'h0300, 2 * NumEvents);
  endtask

  task automatic set_timing(input logic [4:0] latency, input logic [3:0] align,
                            input logic [11:0] orbit_len);
    reg_write(16'h0010, '{8'(latency), 8'(align), orbit_len[7:0], 8'(orbit_len[11:8])});
  endtask

  task automatic try_commit(input string what);
    reg_write1(16'h0002, 8'h01);
    wait_cycles(4);
    check_counts(what);
    reg_check(16'h0005, 1);
    clear_errors();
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
    if (data !== 8'h53) fail($sformatf("ID right after reset read %h", data));
    i2c_stop();
  endtask

  task automatic test_reset_values();
    check_outputs("reset");
    check_all_registers();
    check_counts("reset values");
  endtask

  task automatic test_shadow();
    logic [7:0] data[$];
    data = {};
    for (int a = 'h10; a <= 'h16; a++) data.push_back(8'($urandom()));
    reg_write(16'h0010, data);
    reg_write(16'h0018, '{8'($urandom()), 8'($urandom())});
    data = {};
    for (int a = 'h20; a <= 'h8F; a++) data.push_back(8'($urandom()));
    reg_write(16'h0020, data);
    check_outputs("shadow burst");
    reg_check(16'h0010, 7);
    reg_check(16'h0018, 2);
    reg_check(16'h0020, 112);
    reg_check(16'h0005, 1);
  endtask

  task automatic test_live();
    reg_write(16'h0100, '{8'h5A, 8'hF3});
    check_outputs("lane enable");
    reg_write(16'h0102, '{8'h81, 8'h04});
    wait_cycles(4);
    check_counts("lane realign");
    reg_check(16'h0100, 4);
    // Read from the kept pointer, which now follows the last byte read
    read_current(16'h0104, 1, 1'b1);
    reg_check(16'h0005, 1);
    clear_errors();
  endtask

  task automatic test_wrong_address();
    logic ack;
    expect_quiet = 1'b1;
    i2c_start();
    i2c_send({4'b0110, ~Strap, 1'b0}, ack);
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
    i2c_send({4'b1110, Strap, 1'b1}, ack);
    if (ack) fail("wrong upper address bits acknowledged");
    i2c_stop();
    expect_quiet = 1'b0;
    reg_check(16'h0010, 1);
  endtask

  task automatic test_unmapped();
    reg_check(16'h0017, 1);
    reg_check(16'h0005, 1);
    clear_errors();
    reg_write1(16'h0500, 8'hAA);
    reg_check(16'h0005, 1);
    clear_errors();
    reg_write(16'h0000, '{8'h12, 8'h34});
    reg_write1(16'h0140, 8'h77);
    reg_check(16'h0000, 6);
    clear_errors();
    reg_check(16'h0145, 3);
    reg_check(16'h020C, 1);
    reg_check(16'h0328, 1);
    reg_check(16'hFFFF, 1);
    reg_check(16'h0005, 1);
    clear_errors();
  endtask

  task automatic test_status();
    randomize_status();
    pending = 3'b010;
    @(negedge clk);
    commit_err = 2'b01;
    @(negedge clk);
    commit_err = 2'b00;
    m_error[4] = 1'b1;
    reg_check(16'h0003, 3);
    reg_check(16'h0110, Lanes);
    reg_check(16'h0120, Lanes);
    reg_check(16'h0130, Lanes);
    reg_check(16'h0140, 5);
    reg_check(16'h0148, 4);
    @(negedge clk);
    commit_err = 2'b10;
    @(negedge clk);
    commit_err = 2'b00;
    m_error[6] = 1'b1;
    reg_check(16'h0005, 1);
    clear_errors();
    reset_inputs();
  endtask

  task automatic test_commit();
    set_timing(5'd16, 4'd8, 12'd3564);
    pending = 3'b101;
    try_commit("commit while pending");
    pending = 3'b000;
    set_timing(5'd7, 4'd1, 12'd3564);
    try_commit("latency 7");
    set_timing(5'd17, 4'd8, 12'd3564);
    try_commit("latency 17");
    set_timing(5'd12, 4'd0, 12'd3564);
    try_commit("align 0");
    set_timing(5'd10, 4'd6, 12'd3564);
    try_commit("align 6 with latency 10");
    set_timing(5'd16, 4'd8, 12'd63);
    try_commit("orbit 63");
    set_timing(5'd7, 4'd8, 12'd10);
    try_commit("latency and orbit");
    set_timing(5'd10, 4'd5, 12'd64);
    try_commit("smallest valid commit");
    set_timing(5'd16, 4'd11, 12'd4095);
    try_commit("largest valid commit");
    reg_write1(16'h0002, 8'h05);
    wait_cycles(4);
    check_counts("commit with error clear");
    reg_check(16'h0005, 1);
    check_outputs("commit");
  endtask

  task automatic test_pending_refusal();
    pending = 3'b011;
    reg_write1(16'h0010, 8'h09);
    reg_write1(16'h0030, 8'h12);
    reg_check(16'h0010, 1);
    reg_check(16'h0005, 1);
    clear_errors();
    reg_write(16'h0200, '{8'h11, 8'h22});
    reg_write1(16'h020A, 8'h01);
    reg_check(16'h0200, 12);
    reg_check(16'h0005, 1);
    clear_errors();
    // Live registers stay writable
    reg_write1(16'h0100, 8'hC3);
    check_outputs("pending");
    pending = 3'b000;
    wait_cycles(4);
    check_counts("pending refusal");
  endtask

  task automatic window_access(input logic [SramAw-1:0] addr, input logic [7:0] cmd);
    reg_write(16'h0208, '{addr[7:0], 8'(addr[8]), cmd});
    wait_cycles(200);
    reg_check(16'h0200, 12);
  endtask

  task automatic test_window();
    logic [7:0] data[$];
    store_bank = 1'b1;
    data = {};
    for (int b = 0; b < 8; b++) data.push_back(8'($urandom()));
    reg_write(16'h0200, data);
    window_access(9'h005, 8'h01);
    window_access(9'h105, 8'h01);
    reg_check(16'h0005, 1);
    clear_errors();
    // Read back through a clean WDATA
    reg_write(16'h0200, '{8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00});
    window_access(9'h005, 8'h02);
    store_mem[9'h1F0]   = 64'hDEAD_BEEF_0123_4567;
    store_flags[9'h1F0] = 2'b01;
    window_access(9'h1F0, 8'h02);
    store_flags[9'h0FC] = 2'b10;
    store_mem[9'h0FC]   = 64'h0;
    window_access(9'h0FC, 8'h02);
    store_bank = 1'b0;
    window_access(9'h005, 8'h01);
    window_access(9'h1F0, 8'h01);
    // Unknown command leaves the window alone
    window_access(9'h1F0, 8'h07);
    reg_check(16'h0005, 1);
    clear_errors();
    check_counts("window");
  endtask

  task automatic test_counters();
    int pulses[NumEvents];
    // Increments
    for (int i = 0; i < NumEvents; i++) pulses[i] = $urandom_range(0, 300);
    for (int c = 0; c < 300; c++) begin
      @(negedge clk);
      for (int i = 0; i < NumEvents; i++) evt_tb[i] = c < pulses[i] && i != EvTmrSlow;
    end
    @(negedge clk);
    evt_tb = '0;
    reg_check(16'h0300, 2 * NumEvents);
    // Saturation, then a clear while every event is active
    @(negedge clk);
    evt_tb = '1;
    evt_tb[EvTmrSlow] = 1'b0;
    wait_cycles(70000);
    reg_check(16'h0300, 2 * NumEvents);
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
      end
    join
    wait_cycles(2);
    reg_check(16'h0300, 2 * NumEvents);
    check_counts("counters");
  endtask

  // A 16-bit read while the counter runs, with a carry into the upper byte
  // during the transfer. The value must be one the counter held while the
  // lower byte was fetched, between the address and the first data bit.
  task automatic test_atomic_read();
    logic ack;
    logic [7:0] low;
    logic [7:0] high;
    int first;
    int last;
    logic found;
    watch_index = 3;
    reg_write1(16'h0002, 8'h02);
    @(negedge clk);
    watching  = 1'b1;
    evt_tb[3] = 1'b1;
    wait_cycles(200);
    set_pointer(16'h0306);
    i2c_start();
    i2c_send(device(1'b1), ack);
    first = watch_hist.size();
    expect_ack(ack, "device address for counter read");
    i2c_receive(1'b0, low);
    last = watch_hist.size();
    i2c_receive(1'b1, high);
    i2c_stop();
    @(negedge clk);
    evt_tb = '0;
    watching = 1'b0;
    found = 1'b0;
    for (int t = first - 400; t <= first; t++) begin
      if (watch_hist[t] == {high, low}) found = 1'b1;
    end
    if (!found) fail($sformatf("counter read %h%h is not a value the counter held", high, low));
    if (watch_hist[last] - watch_hist[first] < 256) fail("atomic read saw no carry");
    // The model takes the counter as the test found it
    m_cap_count[3] = high;
    wait_cycles(2);
    reg_write1(16'h0002, 8'h02);
    wait_cycles(2);
    reg_check(16'h0306, 2);
  endtask

  // A pulse on synchronizer 0, then an upset in one counter copy zero to
  // five cycles later. Every upset must be counted in the cycle after it.
  task automatic test_sync_pulse();
    localparam int unsigned UpsetBit = EvPhaseError * CounterW;
    reg_write1(16'h0002, 8'h02);
    upsets_planted = 1'b1;
    for (int d = 0; d < 6; d++) begin
      @(negedge clk);
      u_rst_gen.g_sync[0].u_sync.sync_q[1] = 1'b0;
      #0.1;
      if (dut.u_release.u_armed.g_copy[0].copy_q !== 2'b00) fail("synchronizer 0 pulse did not reach copy 0");
      repeat (d) @(negedge clk);
      dut.u_counters.u_count.g_copy[1].copy_q[UpsetBit] = 1'b1;
      @(negedge clk);
      if (evt_dut[EvTmrSlow] !== 1'b1) begin
        fail($sformatf("counter copy upset %0d cycles after a synchronizer 0 pulse not counted", d));
      end
      wait_cycles(10);
    end
    upsets_planted = 1'b0;
    reg_check(16'h0300, 2 * NumEvents);
  endtask

  task automatic test_spikes();
    logic [7:0] data[$];
    spikes = 1'b1;
    data   = {};
    for (int i = 0; i < 4; i++) data.push_back(8'($urandom()));
    reg_write(16'h0050, data);
    reg_check(16'h0050, 4);
    spikes = 1'b0;
    check_outputs("spikes");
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
      reg_write(16'h0050, data);
      reg_check(16'h0050, 4);
      upset_scl = 1'b0;
      upset_sda = 1'b0;
      wait_cycles(30);
    end
    corner = CornerEither;
    if (sync_upsets < 100) fail($sformatf("only %0d synchronizer upsets planted", sync_upsets));
    check_outputs("synchronizer upsets");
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
    set_pointer(16'h0015);
    for (int b = 7; b >= 5; b--) clock_bit(1'b1, 1'b1, unused);
    i2c_start();
    i2c_send(device(1'b1), ack);
    expect_ack(ack, "device address after abandoned byte");
    i2c_receive(1'b1, data);
    if (data !== model_read(16'h0015)) fail("CONV_SHIFT changed by an abandoned byte");
    i2c_stop();
    // STOP in the middle of a read byte, while the target leaves SDA high
    reg_write1(16'h0018, 8'hFF);
    set_pointer(16'h0018);
    i2c_start();
    i2c_send(device(1'b1), ack);
    expect_ack(ack, "device address before abandoned read");
    sda_drv = 1'b1;
    for (int b = 7; b >= 3; b--) clock_bit(1'b0, 1'b0, unused);
    i2c_stop();
    read_current(16'h0018, 2, 1'b1);
    reg_check(16'h0010, 2);
    reg_check(16'h0005, 1);
  endtask

  task automatic test_reset_in_transfer();
    logic [7:0] data[$];
    logic ack;
    data = {};
    for (int i = 0; i < 6; i++) data.push_back(8'($urandom()));
    set_pointer(16'h0060);
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          i2c_send(data[i], ack);
          if (i < 1) begin
            expect_ack(ack, "byte before reset");
            model_write(16'(16'h0060 + i), data[i]);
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
    model_reset();
    check_outputs("after reset");
    reg_check(16'h0060, 8);
    reg_check(16'h0000, 6);
    reg_check(16'h0010, 7);
    reg_check(16'h0100, 4);
    reg_check(16'h0300, 2 * NumEvents);
  endtask

  task automatic test_standard_mode();
    t_low   = 4700;
    t_high  = 4000;
    t_setup = 250;
    reg_write1(16'h0019, 8'hA5);
    reg_check(16'h0019, 1);
    t_low   = 500;
    t_high  = 260;
    t_setup = 50;
    check_outputs("standard mode");
  endtask

  initial begin
    reset_inputs();
    model_reset();
    exp_commits = 0;
    exp_realigns = 0;
    exp_realign_bits = '0;
    exp_clears = 0;

    test_first_cycle();
    test_reset_values();
    test_shadow();
    test_live();
    test_wrong_address();
    test_unmapped();
    test_status();
    test_commit();
    test_pending_refusal();
    test_window();
    test_counters();
    test_atomic_read();
    test_sync_pulse();
    test_spikes();
    test_sync_upsets();
    test_abandon();
    test_standard_mode();
    test_reset_in_transfer();
    check_counts("end");

    if (errors == 0) $display("tb_sl_slow: PASS");
    else $display("tb_sl_slow: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(50ms);
    $display("FAIL timeout");
    $display("tb_sl_slow: FAIL");
    $finish;
  end

endmodule
