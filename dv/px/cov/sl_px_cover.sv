// Each checker takes a few signals of the module it is bound into.
/* verilator lint_off UNUSEDSIGNAL */

// ACCEPTANCE
// One instance per lane, so every point adds the hits of the eight groups.
module sl_px_cover_lane
  import sl_px_pkg::*;
(
    input logic                   clk_i,
    input logic        [     2:0] rst_ni,
    input logic                   resync,
    input logic                   checked,  // record in the check stage
    input logic                   masked,
    input logic                   push,     // accepted
    input logic                   late_o,
    input logic                   order_o,
    input logic                   full_o,
    input logic        [ TsW-1:0] age,      // age of the checked record
    input sl_px_rcfg_t            rcfg,
    input logic        [PtrW-1:0] used      // reserved and not yet freed
);

  c_record_accepted :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) push);
  c_record_masked :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) checked && masked && !resync);
  c_record_late :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) late_o);
  c_record_out_of_order :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) order_o);
  c_record_full :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) full_o);
  c_record_age_drain :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) push && age == TsW'(rcfg.drain));
  c_record_resync_unchecked :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) checked && resync);
  c_memory_full :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    used == PtrW'(SL_PX_CFG.mem_words));

endmodule

// FAST COMMANDS
module sl_px_cover_fcmd
  import sl_prim_pkg::*;
(
    input logic                 clk_i,
    input logic                 decode_i,
    input logic [FcmdCodes-1:0] near_code,
    input logic                 orbit_start_o,
    input logic                 counter_reset_o,
    input logic                 trigger_o,
    input logic                 resync_o,
    input logic                 corrected_o,
    input logic                 detected_o
);

  c_fcmd_orbit_start :
  cover property (@(posedge clk_i) orbit_start_o);
  c_fcmd_counter_reset :
  cover property (@(posedge clk_i) counter_reset_o);
  c_fcmd_trigger :
  cover property (@(posedge clk_i) trigger_o);
  c_fcmd_resync :
  cover property (@(posedge clk_i) resync_o);
  c_fcmd_reserved :
  cover property (@(posedge clk_i)
    decode_i && (near_code[FcmdIdxLinkReset] || |near_code[FcmdCodes-1:FcmdIdxResync+1]));
  c_fcmd_single_error :
  cover property (@(posedge clk_i) corrected_o);
  c_fcmd_double_error :
  cover property (@(posedge clk_i) detected_o);

endmodule

// SLOT AND ORBIT
// An ORBIT_START in the first half of the orbit is taken as late, one in the
// second half as early.
module sl_px_cover_slot
  import sl_px_pkg::*;
(
    input logic           clk_i,
    input logic [    2:0] rst_ni,
    input logic           boundary,
    input logic           orbit_start_i,
    input logic           counter_reset_i,
    input logic [BxW-1:0] bx,
    input logic [BxW-1:0] bx_last,
    input logic           phase_error_o
);

  c_orbit_on_time :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    boundary && orbit_start_i && bx == bx_last);
  c_orbit_early :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    boundary && orbit_start_i && bx < bx_last && bx >= bx_last >> 1);
  c_orbit_late :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    boundary && orbit_start_i && bx < bx_last >> 1);
  c_orbit_wrap :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    boundary && !orbit_start_i && bx == bx_last);
  c_phase_error :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) phase_error_o);

endmodule

// RUN CONFIGURATION
module sl_px_cover_run_cfg (
    input logic       clk_i,
    input logic [2:0] rst_ni,
    input logic       apply_i,
    input logic       shadow_ok
);

  c_config_applied :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) apply_i && shadow_ok);
  c_config_refused :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) apply_i && !shadow_ok);

endmodule

// QUEUE, SKIP RUNS AND BUSY
module sl_px_cover_trigger
  import sl_px_pkg::*;
(
    input logic                                       clk_i,
    input logic [                                2:0] rst_ni,
    input logic                                       running,
    input logic [                         CycleW-1:0] cyc,
    input logic                                       resync,
    input logic                                       move,
    input logic                                       skip,
    input logic                                       lost,
    input logic                                       capture,
    input logic [                         LevelW-1:0] level_o,
    input logic [    $clog2(SL_PX_CFG.queue_depth):0] stored,
    input logic [$clog2(SL_PX_CFG.skip_runs + 1)-1:0] runs,
    input logic                                       busy_o
);

  c_queue_full :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    level_o == LevelW'(SL_PX_CFG.queue_depth));
  c_trigger_skipped :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) skip && !lost);
  c_run_enters_queue :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) move);
  c_run_enters_trigger_skipped :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) move && skip);
  c_four_runs :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) runs == 3'(SL_PX_CFG.skip_runs));
  c_fifth_run :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) skip && lost);
  c_resync_drops_entries :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    running && cyc == '0 && resync && stored != '0);
  c_resync_drops_runs :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    running && cyc == '0 && resync && runs != '0);
  c_resync_after_capture :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    running && cyc == '0 && resync && $past(
      capture
  ));
  c_busy_rise :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $rose(busy_o));
  c_busy_fall :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $fell(busy_o));

endmodule

module sl_px_cover_runs (
    input logic       clk_i,
    input logic [2:0] rst_ni,
    input logic [2:0] close_i,
    input logic       open
);

  logic close;

  assign close = (close_i[0] & close_i[1]) | (close_i[1] & close_i[2]) | (close_i[0] & close_i[2]);

  c_counter_reset_in_run :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) close && open);

endmodule

// EVENTS
module sl_px_cover_readout
  import sl_px_pkg::*;
(
    input logic                 clk_i,
    input logic           [2:0] rst_ni,
    input logic                 trailer,
    input logic                 resync,
    input sl_px_trailer_t       trailer_word,
    input logic                 due,
    input logic                 double_err
);

  c_event_hits :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    trailer && trailer_word.hits > HitCountW'(1) && trailer_word.flags == '0);
  c_event_skipped :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    trailer && trailer_word.flags.skipped);
  c_event_no_data :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    trailer && trailer_word.flags.no_data);
  c_event_truncated :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    trailer && trailer_word.flags.truncated);
  c_event_hits_lost :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    trailer && trailer_word.flags.hits_lost);
  c_event_mem_error :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    trailer && trailer_word.flags.mem_error);
  c_event_mem_error_record :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) due && double_err);
  c_event_resync_cut :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    trailer && resync && trailer_word.hits != '0);

endmodule

// COUNTERS
module sl_px_cover_counters
  import sl_px_pkg::*;
(
    input logic                                       clk_i,
    input logic       [            2:0]               rst_ni,
    input sl_px_evt_t                                 evt_i,
    input logic       [NumCounters-1:0][CounterW-1:0] count_q,
    input logic                                       clear_i
);

  logic [NumEvents-1:0] saturated;

  for (genvar i = 0; i < NumEvents; i++) begin : g_counter
    assign saturated[i] = evt_i[i] && count_q[i] == '1;
  end

  c_counter_saturated :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) |saturated && !clear_i);
  c_counters_cleared :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) clear_i && count_q != '0);

endmodule

// REGISTER ACCESS
module sl_px_cover_regfile (
    input logic       clk_i,
    input logic [2:0] rst_ni,
    input logic       rd_unmapped,
    input logic       wr_unmapped,
    input logic       shadow_write
);

  c_reg_unmapped_read :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) rd_unmapped);
  c_reg_unmapped_write :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) wr_unmapped);
  c_reg_shadow_write :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) shadow_write);

endmodule

// PORTS AND ERROR COUNTS
// The header of a trigger that met an idle queue must leave by crossing k + 3,
// 16 cycles after its pulse in cycle 0 of crossing k + 1. With the queue
// count at zero the output FIFO holds no event word, so the next header on
// link 0 is the trigger's own.
// The harness turns assertions and cover points off through a reset, so a
// reset that cuts a running block is recorded in unreset flops and counted
// at the next first slot.
module sl_px_cover_top
  import sl_px_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic        [            2:0]            rst_sync_n,
    input logic                                     running,
    input sl_px_trig_t [            2:0]            trig,
    input sl_px_cmd_t  [            2:0]            cmd,
    input logic        [     LevelW-1:0]            queue_level,
    input logic        [            2:0]            head_valid,
    input logic                                     out_strobe,
    input logic        [NumOutLinks-1:0][WordW-1:0] out_data,
    input sl_px_evt_t                               evt_all
);

  logic       waiting;
  logic [4:0] age;
  logic       header_out;
  logic       ran_q;  // running at the previous edge
  logic       cut_q;  // a reset fell while the block ran

  assign header_out = out_strobe && out_data[0][WordW-1-:2] == WordHeader;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      age <= '0;
    end else if (trig[0].valid && queue_level == '0 && head_valid == '0) begin
      waiting <= 1'b1;
      age <= '0;
    end else if (cmd[0].resync || header_out) begin
      waiting <= 1'b0;
    end else if (waiting && age != '1) begin
      age <= age + 1'b1;
    end
  end

  initial begin
    ran_q = 1'b0;
    cut_q = 1'b0;
  end

  always @(posedge clk) begin
    ran_q <= running;
    if (!rst_n && ran_q) begin
      cut_q <= 1'b1;
    end else if (running) begin
      cut_q <= 1'b0;
    end
  end

  c_header_by_k3 :
  cover property (@(posedge clk) disable iff (rst_sync_n != 3'b111)
    waiting && header_out && age < 5'd16);
  c_restart_after_cut :
  cover property (@(posedge clk) disable iff (rst_sync_n != 3'b111) $rose(running) && cut_q);
  c_mem_single_error :
  cover property (@(posedge clk) disable iff (rst_sync_n != 3'b111) evt_all[EvMemSingle]);
  c_mem_double_error :
  cover property (@(posedge clk) disable iff (rst_sync_n != 3'b111) evt_all[EvMemDouble]);
  c_buffer_single_error :
  cover property (@(posedge clk) disable iff (rst_sync_n != 3'b111) evt_all[EvBufSingle]);
  c_buffer_double_error :
  cover property (@(posedge clk) disable iff (rst_sync_n != 3'b111) evt_all[EvBufDouble]);

endmodule

// COVERAGE FILE OF THE TOP-LEVEL HARNESS
// The C++ harness never writes the coverage database, so the model writes it
// from a final block, to the file named by +verilator+coverage+file+.
module sl_px_cover_write;
  final $c("vlSymsp->_vm_contextp__->coveragep()->write();");
endmodule

bind sl_px_hit_lane sl_px_cover_lane u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .resync (resync),
    .checked(lane_q.check.valid),
    .masked (lane_q.check.masked),
    .push   (push),
    .late_o (late_o),
    .order_o(order_o),
    .full_o (full_o),
    .age    (g_copy[0].check_age),
    .rcfg   (rcfg_i[0]),
    .used   (g_copy[0].used)
);
bind sl_px_fcmd_decode sl_px_cover_fcmd u_cover (.*);
bind sl_px_slot_count sl_px_cover_slot u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .boundary       (boundary),
    .orbit_start_i  (orbit_start_i),
    .counter_reset_i(counter_reset_i),
    .bx             (xing_q.bx),
    .bx_last        (bx_last),
    .phase_error_o  (phase_error_o)
);
bind sl_px_run_cfg sl_px_cover_run_cfg u_cover (.*);
bind sl_px_trigger sl_px_cover_trigger u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .running(cin.running),
    .cyc    (cin.cyc),
    .resync (cin.resync),
    .move   (voted.move),
    .skip   (voted.skip),
    .lost   (lost),
    .capture(capture),
    .level_o(level_o),
    .stored (stored),
    .runs   (runs),
    .busy_o (busy_o)
);
bind sl_px_skip_runs sl_px_cover_runs u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .close_i(close_i),
    .open   (fifo_q.open)
);
bind sl_px_readout sl_px_cover_readout u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .trailer     (trailer),
    .resync      (resync),
    .trailer_word(trailer_word),
    .due         (due),
    .double_err  (mem_rd_rsp_i.double_err)
);
bind sl_px_counters sl_px_cover_counters u_cover (.*);
bind sl_px_regfile sl_px_cover_regfile u_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_unmapped (rd_unmapped),
    .wr_unmapped (wr_unmapped),
    .shadow_write(wr && kind == KindShadow)
);
bind sl_px_top sl_px_cover_top u_cover (.*);
bind sl_px_top sl_px_cover_write u_cover_write ();

/* verilator lint_on UNUSEDSIGNAL */
