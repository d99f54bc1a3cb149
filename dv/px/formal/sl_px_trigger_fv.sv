// Proof harness: the trigger unit's queue count, queue occupancy and free pointer.
module sl_px_trigger_fv
  import sl_px_pkg::*;
#(
    parameter int unsigned DEPTH = SL_PX_CFG.queue_depth,
    parameter int unsigned GROUPS = 1,  // groups whose pointers the entries keep
    localparam int unsigned RetireW = 2,
    localparam int unsigned StoredW = $clog2(DEPTH) + 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      go_i,             // this marker starts the first slot
    input logic                      resync_i,         // fast command decoded in this crossing
    input logic                      counter_reset_i,
    input logic                      trigger_i,
    input logic        [ EventW-1:0] number_i,
    input logic        [    TsW-1:0] seq_i,            // crossing and since(c), free
    input logic        [ SinceW-1:0] since_i,
    input sl_px_rcfg_t               rcfg_i,           // applied at the start
    input sl_px_row_t                row_i,            // table row of a response
    input logic                      written_i,
    input logic                      row_double_i,
    input logic                      pop_i,
    input logic        [RetireW-1:0] retire_i
);

  localparam logic [PtrW-1:0] MemWords = PtrW'(SL_PX_CFG.mem_words);
  localparam logic [CycleW-1:0] LastCyc = CycleW'(SL_PX_CFG.slot_cycles - 1);
  localparam logic [CycleW-1:0] CycIdleRsp = CycleW'(TableReadLatency);

  function automatic sl_px_cfg_t harness_cfg();
    sl_px_cfg_t cfg;
    cfg = SL_PX_CFG;
    cfg.queue_depth = DEPTH;
    return cfg;
  endfunction

  localparam sl_px_cfg_t Cfg = harness_cfg();

  // QUEUE ENTRY
  // The proofs check the free pointer of group 0, so their entries keep the
  // pointers of that group only and the other free pointers follow zero
  // starts. Simulation keeps every group.
  typedef struct packed {
    logic                        skip;
    logic [1:0]                  number;
    logic [1:0]                  count;
    logic [1:0]                  bx;
    logic [1:0]                  crossing;
    logic                        no_data;
    logic                        hits_lost;
    logic                        mem_error;
    logic [GROUPS-1:0][PtrW-1:0] start;
    logic [GROUPS-1:0][PtrW-1:0] stop;
  } entry_t;

  // TIMEBASE
  logic run_q;
  logic [CycleW-1:0] cyc_q;
  logic boundary;
  logic apply;
  sl_px_rcfg_t rcfg_q;
  sl_px_cmd_t cmd_q;
  sl_px_trig_t trig_q;

  assign boundary = run_q && cyc_q == LastCyc;
  assign apply = !run_q || (boundary && resync_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      cyc_q  <= '0;
      rcfg_q <= RcfgReset;
      cmd_q  <= '0;
      trig_q <= '0;
    end else begin
      cyc_q <= cyc_q + 1'b1;
      if (!run_q) begin
        run_q <= cyc_q == '0 && go_i;
      end
      if (apply) begin
        rcfg_q <= rcfg_i;
      end
      cmd_q <= '{resync: boundary && resync_i, counter_reset: boundary && counter_reset_i};
      trig_q <= '{
          valid: boundary && trigger_i,
          crossing: seq_i - TsW'(rcfg_q.latency),
          number: number_i
      };
    end
  end

  sl_px_tick_t tick;

  assign tick = '{running: run_q, cyc: cyc_q, seq: seq_i, since: since_i};

  // TABLE
  // Every request is answered TableReadLatency cycles later with any row.
  sl_px_row_req_t row_req;
  sl_px_row_rsp_t row_rsp;
  logic [TableReadLatency-1:0] req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else begin
      req_q <= {req_q[TableReadLatency-2:0], row_req.valid};
    end
  end

  assign row_rsp = '{
          valid: req_q[TableReadLatency-1],
          row: row_i,
          written: written_i,
          double_err: row_double_i
      };

  // TRIGGER UNIT
  logic [2:0][NumGroups-1:0][PtrW-1:0] free;
  entry_t head;
  logic [2:0] head_valid;
  logic head_loaded;
  logic pop;
  logic [LevelW-1:0] level;

  assign pop = pop_i && head_valid[0];

  /* verilator lint_off PINCONNECTEMPTY */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  sl_px_trigger #(
      .CFG    (Cfg),
      .event_t(entry_t)
  ) u_trigger (
      .clk_i       (clk_i),
      .rst_ni      ({3{rst_ni}}),
      .rst_vote_ni (rst_ni),
      .tick_i      ({3{tick}}),
      .rcfg_i      ({3{rcfg_q}}),
      .cmd_i       ({3{cmd_q}}),
      .trig_i      ({3{trig_q}}),
      .row_req_o   (row_req),
      .row_rsp_i   (row_rsp),
      .free_o      (free),
      .head_o      (head),
      .head_valid_o(head_valid),
      .pop_i       ({3{pop}}),
      .retire_i    ({3{retire_i}}),
      .busy_o      (),
      .level_o     (level),
      .discard_o   (),
      .evt_o       ()
  );
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on PINCONNECTEMPTY */

  // READOUT
  // Popped entries wait in the output FIFO until their last trailer leaves,
  // at most two per strobe in cycle 0.
  logic [7:0] sent_q;  // popped, last trailer not yet sent
  logic retire_ok;

  assign retire_ok = retire_i == '0 ||
      (run_q && cyc_q == '0 && 8'(retire_i) <= sent_q && retire_i <= RetireW'(2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_q + 8'(pop) - 8'(retire_i);
    end
  end

  // UNIT STATE
  logic [LevelW-1:0] count;
  logic [1:0] entered;
  logic [StoredW-1:0] stored;
  logic [$clog2(SL_PX_CFG.skip_runs + 1)-1:0] runs;
  logic head_clean;
  logic next_loaded;
  logic next_clean;
  logic [PtrW-1:0] next_start;
  logic [PtrW-1:0] idle;
  logic [PtrW-1:0] free_now;
  logic [PtrW-1:0] free_q;
  logic skip_pend;
  logic capturing;
  logic [1:0] queue_stages;
  logic restart_q;

  assign count = u_trigger.ctl_q.count;
  assign entered = u_trigger.ctl_q.entered;
  assign stored = u_trigger.stored;
  assign runs = u_trigger.runs;
  assign head_loaded = u_trigger.head_loaded;
  assign head_clean = u_trigger.head_clean;
  assign next_loaded = u_trigger.next_loaded;
  assign next_clean = u_trigger.next_clean;
  assign next_start = u_trigger.next_start[0];
  assign idle = u_trigger.idle[0];
  assign free_now = free[0][0];
  assign skip_pend = u_trigger.ctl_q.skip_pend;
  assign capturing = u_trigger.capture;
  assign queue_stages = 2'(u_trigger.u_queue.ctl_q.head_loaded) +
      2'(u_trigger.u_queue.ctl_q.next_loaded) + 2'(u_trigger.u_queue.ctl_q.fetch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
      restart_q <= 1'b1;
    end else begin
      free_q <= free_now;
      restart_q <= cmd_q.resync;
    end
  end

  // TABLE ROWS FOR THE FREE POINTER
  // The row read for an empty queue advances by one crossing at a time, so
  // its end pointer of group 0 only moves forward, and once written since
  // the start it stays written. The lanes drop records rather than reserve
  // more than the memory holds past the free pointer, so no row ends more
  // than that far ahead of it.
  logic idle_rsp;
  logic [PtrW-1:0] idle_next;
  logic written_q;

  assign idle_rsp  = row_rsp.valid && run_q && cyc_q == CycIdleRsp && !cmd_q.resync;
  assign idle_next = row_i.ends[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (cmd_q.resync) begin
      written_q <= 1'b0;
    end else if (idle_rsp && written_i && !row_double_i) begin
      written_q <= 1'b1;
    end
  end

  // QUEUE CONTRACT
  // The queue proof shows that the head is the oldest entry written and the
  // next stage the one behind it, intact. The queue memory is cut here, so
  // the harness keeps the start and skip flag of every written entry at its
  // slot and holds the decoded stages to them.
  localparam int unsigned AddrW = $clog2(DEPTH);

  logic [DEPTH-1:0][PtrW-1:0] ghost_start_q;
  logic [DEPTH-1:0] ghost_skip_q;
  logic [StoredW-1:0] wr_ptr;
  logic [StoredW-1:0] rd_ptr;
  logic [AddrW-1:0] head_slot;
  logic [AddrW-1:0] next_slot;

  assign wr_ptr = u_trigger.u_queue.ctl_q.wr_ptr;
  assign rd_ptr = u_trigger.u_queue.ctl_q.rd_ptr;
  assign head_slot = AddrW'(rd_ptr);
  assign next_slot = AddrW'(rd_ptr + 1'b1);

  always_ff @(posedge clk_i) begin
    if (u_trigger.u_queue.act.write) begin
      ghost_start_q[AddrW'(wr_ptr)] <= u_trigger.entry.start[0];
      ghost_skip_q[AddrW'(wr_ptr)]  <= u_trigger.entry.skip;
    end
  end

  // Entries in queue order lie between the free pointer and the idle value,
  // except a skip entry at the head, which the free pointer may pass.
  logic [DEPTH-1:0] ordered;

  for (genvar j = 0; j < DEPTH; j++) begin : g_order
    logic [AddrW-1:0] offset;
    logic [ PtrW-1:0] gap;
    logic [ PtrW-1:0] gap_after;

    assign offset = AddrW'(j) - head_slot;
    assign gap = ghost_start_q[j] - free_now;
    assign gap_after = (StoredW'(offset) + 1'b1 < stored) ?
        ghost_start_q[(j+1)%DEPTH] - free_now : idle - free_now;
    assign ordered[j] = StoredW'(offset) >= stored || gap <= gap_after ||
        (offset == '0 && ghost_skip_q[j]);
  end

  // A skip entry at the head with an entry behind it
  logic skip_head_next;

  assign skip_head_next = head_loaded && head_clean && head.skip && next_loaded && next_clean;

  // ASSERTIONS
`ifdef FORMAL
  logic init_done = 1'b0;

  always_ff @(posedge clk_i) begin
    init_done <= 1'b1;
    assume (rst_ni == init_done);
    // One code per crossing
    assume (32'(resync_i) + 32'(counter_reset_i) + 32'(trigger_i) <= 1);
    assume (rcfg_i.window >= WindowW'(1) && rcfg_i.window <= WindowW'(WindowMax));
    assume (retire_ok);
`ifdef TRIGGER_FREE
    if (init_done && rst_ni && head_loaded) begin
      assume (head.start[0] == ghost_start_q[head_slot] && head.skip == ghost_skip_q[head_slot]);
    end
    if (init_done && rst_ni && next_loaded) assume (next_start == ghost_start_q[next_slot]);
    if (idle_rsp) begin
      if (written_q) assume (written_i);
      if (written_i && !row_double_i) begin
        assume (PtrW'(idle_next - free_now) >= PtrW'(idle - free_now));
        assume (PtrW'(idle_next - free_now) <= MemWords);
      end
    end
`endif
    if (init_done && rst_ni) begin
`ifdef TRIGGER_COUNT
      // Entries counted are stored, popped and not yet sent, or entered and
      // not yet written.
      assert (8'(count) + 8'(entered) == 8'(stored) + sent_q + 8'(skip_pend) + 8'(capturing));
      assert (count + LevelW'(entered) <= LevelW'(DEPTH));
      assert (sent_q <= 8'(DEPTH) && stored <= StoredW'(DEPTH));
      assert (entered <= 2'd2 && 2'(skip_pend) + 2'(capturing) <= entered);
      if (skip_pend) assert (cyc_q >= 3'd1 && cyc_q <= 3'd3);
      if (cyc_q == '0) assert (!skip_pend && !capturing);
      if (!run_q) assert (!skip_pend && !capturing && entered == '0);
      assert (StoredW'(queue_stages) <= stored);
      assert (count <= LevelW'(DEPTH));
      assert (LevelW'(stored) <= count + LevelW'(entered));
      assert (runs <= 3'(SL_PX_CFG.skip_runs));
`endif
`ifdef TRIGGER_FREE
      assert (StoredW'(queue_stages) <= stored && stored <= StoredW'(DEPTH));
      assert (&ordered);
      if (!written_q) assert (idle == '0 && free_now == '0);
      if (restart_q) begin
        assert (free_now == '0);
      end else begin
        assert (PtrW'(free_now - free_q) <= MemWords);
      end
      assert (PtrW'(idle - free_now) <= MemWords);
      if (head_loaded && head_clean && !head.skip) begin
        assert (PtrW'(head.start[0] - free_now) <= MemWords);
      end
      if (skip_head_next) begin
        assert (PtrW'(next_start - free_now) <= MemWords);
      end
`endif
    end
`ifdef TRIGGER_FREE
    if (init_done && rst_ni) cover (skip_head_next);
`endif
  end
`else
  a_one_code :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    32'(resync_i) + 32'(counter_reset_i) + 32'(trigger_i) <= 1);
  a_window :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    rcfg_i.window >= WindowW'(1) && rcfg_i.window <= WindowW'(WindowMax));
  a_retire :
  assume property (@(posedge clk_i) disable iff (!rst_ni) retire_ok);
  a_idle_written :
  assume property (@(posedge clk_i) disable iff (!rst_ni) idle_rsp && written_q |-> written_i);
  a_idle_forward :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    idle_rsp && written_i && !row_double_i |->
      PtrW'(idle_next - free_now) >= PtrW'(idle - free_now) &&
      PtrW'(idle_next - free_now) <= MemWords);

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= LevelW'(DEPTH));
  a_stored_in_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    LevelW'(stored) <= count + LevelW'(entered));
  a_runs_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) runs <= 3'(SL_PX_CFG.skip_runs));
  a_free_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_q.resync |=> free_now == '0);
  a_free_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cmd_q.resync |=> PtrW'(free_now - $past(
      free_now
  )) <= MemWords);
  a_free_behind_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) PtrW'(idle - free_now) <= MemWords);
  a_free_behind_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_loaded && head_clean && !head.skip |-> PtrW'(head.start[0] - free_now) <= MemWords);
  a_free_behind_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skip_head_next |-> PtrW'(next_start - free_now) <= MemWords);
  c_skip_head_next :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_head_next);
`endif

endmodule
