// Proof harness: a drain lane's pointers stay ordered, every accepted record is written once at its address, and the BX table closes exactly the accepted records.
module sl_px_lane_fv
  import sl_px_pkg::*;
#(
    parameter int unsigned DRAIN_MAX = DrainMax,  // largest D the harness applies
    parameter bit EXACT_TIME = 1'b1,  // else the crossing and since(c) are free
    localparam int unsigned FifoDepth = SL_PX_CFG.in_fifo_depth,
    // Writes take every other cycle, so the last record of a full FIFO is
    // written within two cycles per record, plus one for the slot phase.
    localparam int unsigned WriteMax = 2 * FifoDepth + 1
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    go_i,         // this marker starts the first slot
    input logic                    resync_i,     // RESYNC decoded in this crossing
    input logic       [DrainW-1:0] drain_i,      // D applied at the start
    input logic                    mask_i,       // group enabled, applied at the start
    input logic       [  PtrW-1:0] advance_i,    // free pointer step
    input logic                    hit_valid_i,
    input sl_px_hit_t              hit_data_i,
    input logic                    pick_i,
    input logic       [   TsW-1:0] seq_i,        // crossing, without EXACT_TIME
    input logic       [SinceW-1:0] since_i
);

  localparam logic [PtrW-1:0] MemWords = PtrW'(SL_PX_CFG.mem_words);
  localparam logic [CycleW-1:0] LastCyc = CycleW'(SL_PX_CFG.slot_cycles - 1);

  // TIMEBASE
  // Built as the timing unit drives it: the slot runs from cycle 1 of the
  // first slot, a RESYNC pulses in cycle 0 of the next crossing and restarts
  // since(c), and the configuration changes only then.
  logic run_q;
  logic [CycleW-1:0] cyc_q;
  logic [TsW-1:0] seq_q;
  logic [SinceW-1:0] since_q;
  logic resync_q;
  logic [DrainW-1:0] drain_q;
  logic mask_q;
  logic boundary;
  logic apply;

  assign boundary = run_q && cyc_q == LastCyc;
  assign apply = !run_q || (boundary && resync_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
      cyc_q <= '0;
      seq_q <= '0;
      since_q <= '0;
      resync_q <= 1'b0;
      drain_q <= '0;
      mask_q <= 1'b1;
    end else begin
      cyc_q <= cyc_q + 1'b1;
      resync_q <= boundary && resync_i;
      if (!run_q) begin
        run_q <= cyc_q == '0 && go_i;
      end else if (boundary) begin
        seq_q <= seq_q + 1'b1;
        if (resync_i) begin
          since_q <= '0;
        end else if (since_q != '1) begin
          since_q <= since_q + 1'b1;
        end
      end
      if (apply) begin
        drain_q <= drain_i;
        mask_q  <= mask_i;
      end
    end
  end

  sl_px_tick_t  tick;
  sl_px_rcfg_t  rcfg;
  sl_px_cmd_t   cmd;
  sl_px_close_t close;

  // The acceptance rules read the crossing, so with free values every
  // verdict is possible in every cycle.
  if (EXACT_TIME) begin : g_exact
    assign tick = '{running: run_q, cyc: cyc_q, seq: seq_q, since: since_q};
  end else begin : g_free
    assign tick = '{running: run_q, cyc: cyc_q, seq: seq_i, since: since_i};
  end

  assign cmd   = '{resync: resync_q, counter_reset: 1'b0};
  assign close = '{valid: tick.since > SinceW'(drain_q), row: tick.seq - TsW'(drain_q) - 1'b1};

  always_comb begin
    rcfg = RcfgReset;
    rcfg.drain = drain_q;
    rcfg.group_mask = {NumGroups{mask_q}};
  end

  // FREE POINTER
  // The trigger unit restarts it with the lanes at a RESYNC and otherwise
  // moves it forward. It never passes the write pointer, because the rule
  // L >= D + W + 3 keeps every row it reads closed for more than two
  // crossings, which is longer than the lane FIFO takes to drain.
  logic [PtrW-1:0] free_q;
  logic [PtrW-1:0] free_next;
  logic [PtrW-1:0] reserve;
  logic [PtrW-1:0] write;

  assign reserve = u_lane.lane_q.reserve;
  assign write = u_lane.lane_q.write;
  assign free_next = free_q + advance_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else if (resync_q) begin
      free_q <= '0;
    end else begin
      free_q <= free_next;
    end
  end

  // LANE
  sl_px_mem_wr_t mem_wr;
  logic ready;
  logic take;

  /* verilator lint_off PINCONNECTEMPTY */
  sl_px_hit_lane #(
      .CFG  (SL_PX_CFG),
      .GROUP(0)
  ) u_lane (
      .clk_i      (clk_i),
      .rst_ni     ({3{rst_ni}}),
      .rst_vote_ni(rst_ni),
      .tick_i     ({3{tick}}),
      .rcfg_i     ({3{rcfg}}),
      .cmd_i      ({3{cmd}}),
      .close_i    ({3{close}}),
      .free_i     ({3{free_q}}),
      .hit_valid_i(hit_valid_i),
      .hit_data_i (hit_data_i),
      .hit_ready_o(ready),
      .count_o    (),
      .lost_o     (),
      .mem_wr_o   (mem_wr),
      .held_o     (),
      .late_o     (),
      .order_o    (),
      .full_o     (),
      .single_o   (),
      .double_o   (),
      .mismatch_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign take = hit_valid_i && ready;

  // BX TABLE
  // The lane is group 0, and the other groups close no records.
  sl_px_counts_t counts;
  sl_px_row_req_t row_req;
  logic [PtrW-1:0] closing;

  always_comb begin
    counts = '0;
    counts.count[0] = u_lane.count_o;
    counts.lost[0] = u_lane.lost_o;
    counts.bad[0] = u_lane.bad_o;
    row_req = '0;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sl_px_bx_table #(
      .CFG(SL_PX_CFG)
  ) u_table (
      .clk_i       (clk_i),
      .rst_ni      ({3{rst_ni}}),
      .rst_vote_ni (rst_ni),
      .tick_i      ({3{tick}}),
      .rcfg_i      ({3{rcfg}}),
      .cmd_i       ({3{cmd}}),
      .close_i     ({3{close}}),
      .close_bx_i  ('0),
      .counts_i    (counts),
      .row_req_i   (row_req),
      .row_rsp_o   (),
      .lost_count_o(),
      .evt_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign closing = u_table.table_q.closing[0];

  // OPEN RECORDS
  // Records accepted per count slot whose crossing is not yet closed, kept
  // from the acceptance verdicts and the closing rows alone. A RESYNC empties
  // them when since(c) restarts.
  localparam int unsigned Slots = SL_PX_CFG.count_slots;
  localparam logic [CycleW-1:0] CycHold = CycCloseValid;

  logic [Slots-1:0][PtrW-1:0] open_q;
  logic [15:0] open_sum;
  logic [SlotAw-1:0] accept_slot;
  logic [SlotAw-1:0] close_slot;
  logic close_now;

  assign accept_slot = u_lane.lane_q.check.ts[SlotAw-1:0];
  assign close_slot  = close.row[SlotAw-1:0];
  assign close_now   = run_q && cyc_q == CycHold && close.valid && !resync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (boundary && resync_i) begin
      open_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        open_q[slot] <= ((close_now && close_slot == SlotAw'(slot)) ? '0 : open_q[slot]) +
            PtrW'(u_lane.push && accept_slot == SlotAw'(slot));
      end
    end
  end

  always_comb begin
    open_sum = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      open_sum = open_sum + 16'(open_q[slot]);
    end
  end

  // COUNT SLOTS
  // A slot is live from the crossing it counts until its closing read, and
  // in cycle 4 it holds the records of the crossing being closed. The slot
  // of the next crossing is cleared in cycle 5. One slot, fixed for a run,
  // is followed, so that a proof for it holds for every slot.
  localparam int unsigned EntryW = CountW + 1;
  localparam int unsigned EntryCodeW = EntryW + sl_prim_pkg::sl_ecc_bits(EntryW);

  logic [SlotAw-1:0] pick_q;
  logic [SlotAw-1:0] age;
  logic [SlotAw-1:0] next_slot;
  logic live;
  logic pending;
  logic [EntryW-1:0] entry;
  logic entry_single;
  logic entry_double;
  logic [PtrW-1:0] held;
  logic counted;

  always_ff @(posedge clk_i) pick_q <= pick_q;

  assign age = SlotAw'(seq_q) - pick_q;
  assign next_slot = SlotAw'(seq_q + 1'b1);
  assign live = run_q && SinceW'(age) <= since_q &&
      (age <= SlotAw'(drain_q) || (age == SlotAw'(drain_q) + 1'b1 && cyc_q <= CycHold));
  assign pending = u_lane.lane_q.update.valid && !u_lane.lane_q.update.lost && !resync_q &&
      u_lane.lane_q.update.slot == pick_q;

  sl_secded_dec #(
      .DATA_W(EntryW)
  ) u_pick_dec (
      .code_i  (EntryCodeW'(u_lane.u_count.u_array.mem_q[pick_q])),
      .data_o  (entry),
      .single_o(entry_single),
      .double_o(entry_double)
  );

  // Records in the array, the update in flight and the closing hold
  assign held = PtrW'(entry[CountW-1:0]) + PtrW'(pending) +
      ((run_q && cyc_q == CycHold && close.valid && close_slot == pick_q) ?
        PtrW'(u_lane.count_o) : '0);
  assign counted = live ? held == open_q[pick_q] && !entry_single && !entry_double :
      open_q[pick_q] == '0 &&
      !(run_q && cyc_q >= CycHold + 2'd2 && next_slot == pick_q && held != '0);

  // POINTER HISTORY
  logic [PtrW-1:0] reserve_q;
  logic [PtrW-1:0] write_q;
  logic restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
      write_q   <= '0;
      restart_q <= 1'b1;
    end else begin
      reserve_q <= reserve;
      write_q   <= write;
      restart_q <= resync_q;
    end
  end

  // TRACKED RECORD
  // The record taken two cycles before its acceptance is followed from the
  // reservation to its memory write.
  sl_px_hit_t taken_q[2];
  logic push;
  logic tracking_q;
  logic [PtrW-1:0] addr_q;
  sl_px_hit_t record_q;
  logic [7:0] wait_q;
  logic tracked_write;
  sl_px_hit_t written;
  logic written_single;
  logic written_double;

  assign push = u_lane.push;
  assign tracked_write = tracking_q && mem_wr.valid && write == addr_q;

  // Cycles to the next write of the FIFO head: a record is staged in an odd
  // cycle and written in the even cycle after it.
  logic [7:0] write_phase;

  assign write_phase = cyc_q[0] ? 8'd1 : (u_lane.lane_q.staged ? 8'd0 : 8'd2);

  always_ff @(posedge clk_i) begin
    if (take) begin
      taken_q[0] <= hit_data_i;
    end
    taken_q[1] <= taken_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      addr_q <= '0;
      record_q <= '0;
      wait_q <= '0;
    end else if (resync_q) begin
      tracking_q <= 1'b0;
    end else if (tracking_q) begin
      tracking_q <= !tracked_write;
      wait_q <= wait_q + 1'b1;
    end else if (push && pick_i) begin
      tracking_q <= 1'b1;
      addr_q <= reserve;
      record_q <= taken_q[1];
      wait_q <= '0;
    end
  end

  sl_secded_dec #(
      .DATA_W(HitW)
  ) u_written_dec (
      .code_i  (mem_wr.code),
      .data_o  (written),
      .single_o(written_single),
      .double_o(written_double)
  );

  // ASSERTIONS
`ifdef FORMAL
  logic init_done = 1'b0;

  // Helper invariants come first in each group. They hold in every reachable
  // state and make the group inductive.
  always_ff @(posedge clk_i) begin
    init_done <= 1'b1;
    assume (rst_ni == init_done);
    assume (drain_i <= DrainW'(DRAIN_MAX));
    assume (PtrW'(write - free_next) <= PtrW'(write - free_q));
`ifdef LANE_DATA
    // With free crossing values no field of a record steers the lane, so two
    // free bits tell the tracked record from the others. The other bits are
    // held at zero to keep the code logic small.
    assume (hit_data_i[HitW-1:2] == '0);
`endif
    if (init_done && rst_ni) begin
      if (u_lane.lane_q.staged) assert (reserve != write);
`ifdef LANE_POINTERS
      assert (PtrW'(write - free_q) <= PtrW'(reserve - free_q));
      assert (PtrW'(reserve - free_q) <= MemWords);
      assert (PtrW'(reserve - write) <= PtrW'(FifoDepth));
      if (!restart_q) begin
        assert (PtrW'(reserve - reserve_q) <= PtrW'(1));
        assert (PtrW'(write - write_q) <= PtrW'(1));
      end else begin
        assert (reserve == '0 && write == '0);
      end
`endif
`ifdef LANE_RECORD
      if (u_lane.ready_q || u_lane.lane_q.taken || u_lane.lane_q.check.valid || reserve != write) begin
        assert (run_q);
      end
      assert (PtrW'(reserve - write) <= PtrW'(FifoDepth));
      if (tracking_q) begin
        assert (PtrW'(addr_q - write) < PtrW'(reserve - write));
        assert (wait_q + 8'(2 * PtrW'(addr_q - write)) + write_phase < 8'(WriteMax));
      end
      if (tracked_write) assert (mem_wr.addr == addr_q[MemAw-1:0]);
`endif
`ifdef LANE_DATA
      if (tracked_write) assert (written == record_q && !written_single && !written_double);
`endif
`ifdef LANE_COUNTS
      if (resync_q) assert (run_q && cyc_q == '0);
      if (!run_q) begin
        assert (!u_lane.ready_q && !u_lane.lane_q.taken && !u_lane.lane_q.check.valid);
        assert (!u_lane.lane_q.update.valid && since_q == '0 && open_q[pick_q] == '0);
      end
      assert (drain_q <= DrainW'(DRAIN_MAX));
      assert (counted);
      if (close_now && close_slot == pick_q) assert (counts.count[0] == CountW'(open_q[pick_q]));
`endif
    end
  end
`else
  a_drain_range :
  assume property (@(posedge clk_i) disable iff (!rst_ni) drain_i <= DrainW'(DRAIN_MAX));
  a_free_behind_write :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    PtrW'(write - free_next) <= PtrW'(write - free_q));
  a_free_behind_closing :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    !resync_q |-> PtrW'(closing - free_next) <= PtrW'(closing - free_q));

  a_reserve_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) PtrW'(reserve - free_q) <= MemWords);
  a_write_behind_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    PtrW'(reserve - write) <= PtrW'(FifoDepth));
  a_reserve_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resync_q |=> PtrW'(reserve - $past(
      reserve
  )) <= PtrW'(1));
  a_write_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !resync_q |=> PtrW'(write - $past(
      write
  )) <= PtrW'(1));
  a_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resync_q |=> reserve == '0 && write == '0);

  a_tracked_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracking_q |-> PtrW'(addr_q - write) < PtrW'(reserve - write));
  a_tracked_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracking_q |-> wait_q + 8'(2 * PtrW'(addr_q - write)) + write_phase < 8'(WriteMax));
  a_tracked_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_write |-> mem_wr.addr == addr_q[MemAw-1:0]);
  a_tracked_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tracked_write |-> written == record_q && !written_single && !written_double);

  a_closing_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !resync_q |-> open_sum == 16'(PtrW'(reserve - closing)));
  a_closing_behind_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !resync_q |-> PtrW'(closing - free_q) <= PtrW'(reserve - free_q));
  a_slot_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counted);
  a_close_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_now |-> counts.count[0] == CountW'(open_q[close_slot]));
`endif

endmodule
