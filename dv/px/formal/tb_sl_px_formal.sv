// Random simulation of the proof harnesses, whose concurrent assertions must hold in every cycle.
`timescale 1ns / 1ps
module tb_sl_px_formal;
  import sl_px_pkg::*;

  localparam int unsigned Episodes = 4;
  localparam int unsigned EpisodeCycles = 200000;
  localparam logic [PtrW-1:0] MemWords = PtrW'(SL_PX_CFG.mem_words);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycles = 0;

  always #1 clk = ~clk;

  // LANE
  logic lane_go;
  logic lane_resync;
  logic [DrainW-1:0] lane_drain;
  logic lane_mask;
  logic [PtrW-1:0] lane_advance;
  logic lane_valid;
  sl_px_hit_t lane_hit;
  logic lane_pick;

  sl_px_lane_fv u_lane_fv (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .go_i       (lane_go),
      .resync_i   (lane_resync),
      .drain_i    (lane_drain),
      .mask_i     (lane_mask),
      .advance_i  (lane_advance),
      .hit_valid_i(lane_valid),
      .hit_data_i (lane_hit),
      .pick_i     (lane_pick),
      .seq_i      ('0),
      .since_i    ('0)
  );

  // QUEUE
  logic queue_clear;
  logic queue_write;
  logic queue_pop;
  logic queue_pick;
  logic [1:0] queue_skip;
  logic [3:0] queue_ends;
  logic [3:0] queue_tag;

  sl_px_queue_fv u_queue_fv (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(queue_clear),
      .write_i(queue_write),
      .pop_i  (queue_pop),
      .pick_i (queue_pick),
      .skip_i (queue_skip),
      .ends_i (queue_ends),
      .tag_i  (queue_tag)
  );

  // TRIGGER UNIT
  // The unit's assertions check the trigger crossing against the crossing
  // counter, so these count as the timing unit does.
  logic [TsW-1:0] trig_seq = '0;
  logic [SinceW-1:0] trig_since = '0;
  logic trig_go;
  logic trig_resync;
  logic trig_counter_reset;
  logic trig_trigger;
  sl_px_rcfg_t trig_rcfg;
  sl_px_row_t trig_row;
  logic trig_written;
  logic trig_double;
  logic trig_pop;
  logic [1:0] trig_retire;

  sl_px_trigger_fv #(
      .GROUPS(NumGroups)
  ) u_trigger_fv (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .go_i           (trig_go),
      .resync_i       (trig_resync),
      .counter_reset_i(trig_counter_reset),
      .trigger_i      (trig_trigger),
      .number_i       (EventW'($urandom())),
      .seq_i          (trig_seq),
      .since_i        (trig_since),
      .rcfg_i         (trig_rcfg),
      .row_i          (trig_row),
      .written_i      (trig_written),
      .row_double_i   (trig_double),
      .pop_i          (trig_pop),
      .retire_i       (trig_retire)
  );

  // STROBE
  logic strobe_marker;
  logic [7:0] strobe_fcmd;
  sl_px_rcfg_t strobe_shadow;
  sl_px_event_t strobe_head;
  logic strobe_head_valid;
  sl_px_mem_rd_rsp_t strobe_rsp;
  logic strobe_popped = 1'b0;

  always @(posedge clk) strobe_popped <= u_strobe_fv.u_readout.pop_o[0];

  sl_px_strobe_fv u_strobe_fv (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .bx_marker_i  (strobe_marker),
      .fcmd_i       (strobe_fcmd),
      .rcfg_shadow_i(strobe_shadow),
      .head_i       (strobe_head),
      .head_valid_i (strobe_head_valid),
      .mem_rd_rsp_i (strobe_rsp)
  );

  function automatic logic chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  // Inputs change after the rising edge and follow the harness assumptions,
  // which read the harness state of this cycle.
  int unsigned marker_phase;
  sl_px_rcfg_t shadow;

  always @(negedge clk) begin
    logic [PtrW-1:0] room;
    logic [PtrW-1:0] ahead;

    // lane
    lane_go = chance(20);
    lane_resync = chance(1);
    lane_drain = DrainW'($urandom_range(DrainMax));
    lane_mask = chance(95);
    // The free pointer stalls for spells of 5,000 cycles, so the memory fills.
    room = u_lane_fv.write - u_lane_fv.free_q;
    if (PtrW'(u_lane_fv.closing - u_lane_fv.free_q) < room)
      room = u_lane_fv.closing - u_lane_fv.free_q;
    lane_advance = ((cycles / 5000) % 3 != 2 && chance(30)) ? PtrW'($urandom_range(32'(room))) : '0;
    lane_valid = chance(60);
    lane_hit = sl_px_hit_t'($urandom());
    lane_hit.ts = u_lane_fv.seq_q - TsW'($urandom_range(32'(u_lane_fv.drain_q) + 2));
    if (chance(3)) lane_hit.ts = TsW'($urandom());
    lane_pick = chance(10);

    // queue
    queue_clear = chance(1);
    queue_write = !u_queue_fv.write_q && chance(40);
    queue_pop = (u_queue_fv.head_age_q >= 8'(u_queue_fv.POP_WAIT)) || chance(30);
    queue_pick = chance(20);
    queue_skip = 2'($urandom());
    queue_ends = 4'($urandom());
    queue_tag = 4'($urandom());

    // trigger unit, with the queue held full in spells of 5,000 cycles, so
    // that skip runs form and enter the queue behind events
    trig_go = chance(20);
    trig_resync = 1'b0;
    trig_counter_reset = 1'b0;
    trig_trigger = 1'b0;
    case ($urandom_range(
        199
    ))
      0: trig_resync = 1'b1;
      1, 2: trig_counter_reset = 1'b1;
      default: trig_trigger = chance(50);
    endcase
    trig_rcfg = sl_px_rcfg_t'({$urandom(), $urandom(), $urandom()});
    trig_rcfg.window = WindowW'($urandom_range(1, WindowMax));
    trig_row = sl_px_row_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    trig_written = u_trigger_fv.written_q || chance(50);
    trig_double = chance(5);
    for (int g = 0; g < NumGroups; g++) begin
      ahead = MemWords - (u_trigger_fv.u_trigger.idle[g] - u_trigger_fv.free[0][g]);
      trig_row.ends[g] = u_trigger_fv.u_trigger.idle[g] + PtrW'($urandom_range(32'(ahead)));
    end
    trig_pop = chance(15);
    trig_retire = '0;
    if (u_trigger_fv.run_q && u_trigger_fv.cyc_q == '0 && (cycles / 5000) % 3 != 2) begin
      trig_retire = 2'($urandom_range(u_trigger_fv.sent_q > 2 ? 2 : 32'(u_trigger_fv.sent_q)));
    end

    // strobe, with markers mostly on phase
    marker_phase  = (marker_phase + 1) % 8;
    strobe_marker = (marker_phase == 0 && chance(95)) || chance(2);
    case ($urandom_range(
        9
    ))
      0: strobe_fcmd = 8'h55;
      1: strobe_fcmd = 8'h4B;
      2: strobe_fcmd = 8'($urandom());
      default: strobe_fcmd = 8'h00;
    endcase
    shadow = RcfgReset;
    shadow.latency = LatencyW'($urandom_range(16, 500));
    shadow.window = WindowW'($urandom_range(1, WindowMax));
    strobe_shadow = chance(50) ? shadow : sl_px_rcfg_t'({$urandom(), $urandom(), $urandom()});
    // The readout holds on to a head until it pops it, and every read is
    // answered.
    if (strobe_popped) begin
      strobe_head_valid = 1'b0;
    end else if (!strobe_head_valid && chance(20)) begin
      strobe_head_valid = 1'b1;
      strobe_head = sl_px_event_t'({7{$urandom()}});
      for (int g = 0; g < NumGroups; g++) begin
        strobe_head.stop[g] = strobe_head.start[g] + PtrW'($urandom_range(3));
      end
    end
    strobe_rsp = sl_px_mem_rd_rsp_t'($urandom());
    strobe_rsp.valid = 1'b1;
  end

  // EPISODES
  // Each episode starts from reset, so every harness meets its first slot
  // and its empty state again.
  initial begin
    marker_phase = 0;
    strobe_head_valid = 1'b0;
    strobe_head = '0;
    for (int episode = 0; episode < Episodes; episode++) begin
      rst_n = 1'b0;
      repeat (3 + episode) @(posedge clk);
      #0.5 rst_n = 1'b1;
      repeat (EpisodeCycles) begin
        @(posedge clk);
        cycles++;
      end
    end
    $display(
        "tb_sl_px_formal: %0d cycles, %0d tracked records written, %0d full drops, %0d closings with records, %0d queue pops, %0d trigger pops, %0d skipped triggers, %0d cycles with a skip head and an entry behind it, %0d strobes",
        cycles, lane_writes, lane_full, lane_closes, queue_pops, trigger_pops, trigger_skips,
        skip_heads, strobes);
    if (lane_writes == 0 || lane_full == 0 || lane_closes == 0 || queue_pops == 0 || trigger_pops == 0 ||
        trigger_skips == 0 || skip_heads == 0 || strobes == 0) begin
      $display("tb_sl_px_formal: FAIL, a harness saw no traffic");
      $fatal(1);
    end
    $display("tb_sl_px_formal: PASS");
    $finish;
  end

  always @(posedge clk) begin
    if (!rst_n || !u_trigger_fv.run_q) begin
      trig_seq   <= '0;
      trig_since <= '0;
    end else if (u_trigger_fv.boundary) begin
      trig_seq   <= trig_seq + 1'b1;
      trig_since <= trig_resync ? '0 : (trig_since == '1 ? trig_since : trig_since + 1'b1);
    end
  end

  // TRAFFIC
  int unsigned lane_writes = 0;
  int unsigned queue_pops = 0;
  int unsigned trigger_pops = 0;
  int unsigned skip_heads = 0;
  int unsigned lane_closes = 0;
  int unsigned trigger_skips = 0;
  int unsigned lane_full = 0;
  int unsigned strobes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_lane_fv.tracked_write) lane_writes++;
      if (u_queue_fv.leaves) queue_pops++;
      if (u_trigger_fv.pop) trigger_pops++;
      if (u_trigger_fv.skip_head_next) skip_heads++;
      if (u_trigger_fv.u_trigger.voted.skip) trigger_skips++;
      if (u_lane_fv.u_lane.full_o) lane_full++;
      if (u_lane_fv.close_now && u_lane_fv.counts.count[0] != '0) lane_closes++;
      if (u_strobe_fv.strobe) strobes++;
    end
  end

endmodule
