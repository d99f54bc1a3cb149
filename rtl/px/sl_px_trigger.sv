// Trigger unit: capture, queue, skip runs, free pointers and busy.
module sl_px_trigger
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type row_req_t = sl_px_row_req_t,
    parameter type row_rsp_t = sl_px_row_rsp_t,
    parameter type event_t = sl_px_event_t,
    localparam int unsigned RetireW = 2
) (
    input logic clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input logic [2:0] rst_ni,
    input logic rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input sl_px_tick_t [2:0] tick_i,
    input sl_px_rcfg_t [2:0] rcfg_i,
    input sl_px_cmd_t [2:0] cmd_i,
    input sl_px_trig_t [2:0] trig_i,
    output row_req_t row_req_o,
    input row_rsp_t row_rsp_i,
    output logic [2:0][NumGroups-1:0][PtrW-1:0] free_o,
    output event_t head_o,
    output logic [2:0] head_valid_o,
    input logic [2:0] pop_i,
    input logic [2:0][RetireW-1:0] retire_i,
    output logic busy_o,
    output logic [LevelW-1:0] level_o,
    output logic [CounterW-1:0] discard_o,  // added to counter 44
    output logic skip_lost_o,  // a trigger was lost, from voted state
    output sl_px_evt_t evt_o
);

  localparam int unsigned Depth = CFG.queue_depth;
  localparam int unsigned AddrW = $clog2(CFG.queue_depth);
  localparam int unsigned RunsW = $clog2(CFG.skip_runs + 1);
  localparam logic [CycleW-1:0] LastCyc = CycleW'(CFG.slot_cycles - 1);
  localparam logic [CycleW-1:0] CycSkipWrite = 3'd3;  // after the free row is back
  localparam logic [CycleW-1:0] CycCapWrite = LastCyc;  // after the last capture row
  localparam logic [CycleW-1:0] CycBusy = 3'd1;  // busy follows from cycle 2
  localparam sl_px_evt_t OwnEvents = (sl_px_evt_t'(1) << EvSkipped) |
      (sl_px_evt_t'(1) << EvSkipLost) | (sl_px_evt_t'(1) << EvBufSingle) |
      (sl_px_evt_t'(1) << EvBufDouble) | (sl_px_evt_t'(1) << EvTmrTrigger);

  typedef logic [NumGroups-1:0][PtrW-1:0] ptrs_t;

  typedef struct packed {
    logic [LevelW-1:0] count;      // queue count of the crossing
    logic [1:0]        entered;    // entries that entered in this crossing
    logic              skip_pend;  // a run entered, written in CycSkipWrite
    logic              busy;
    ptrs_t             free;
  } ctl_t;

  typedef struct packed {
    logic               running;
    logic [CycleW-1:0]  cyc;
    logic [LevelW-1:0]  busy_level;
    logic               resync;
    logic               trig;
    logic               pop;
    logic [RetireW-1:0] retire;
  } cin_t;

  // Voted state of the submodules, the same for every copy
  typedef struct packed {
    logic [RunsW-1:0] runs;
    logic             capture;
    logic [AddrW:0]   stored;
    logic             head_loaded;
    logic             head_clean;
    logic             head_skip;
    ptrs_t            head_start;
    logic             next_loaded;
    logic             next_clean;
    ptrs_t            next_start;
    ptrs_t            idle;
  } view_t;

  typedef struct packed {
    ctl_t next;
    logic move;   // the oldest run enters the queue
    logic take;   // the trigger is captured
    logic skip;   // the trigger is skipped
    logic write;  // an entry is stored in the queue
  } step_t;

  // CONTROL STEP
  // The count of a crossing is taken in cycle 0 after the strobe's retired
  // entries. Entries that enter count from the end of the crossing.
  function automatic step_t ctl_step(input ctl_t q, input cin_t in, input view_t v);
    step_t s;
    logic [LevelW-1:0] count;
    logic [LevelW-1:0] dropped;
    s = '0;
    s.next = q;
    count = q.count + LevelW'(q.entered) - LevelW'(in.retire);

    if (in.running && in.cyc == '0) begin
      if (in.resync) begin
        dropped = LevelW'(v.stored) - LevelW'(in.pop);
        s.next.count = count - dropped;
        s.next.entered = '0;
        s.next.skip_pend = 1'b0;
      end else begin
        s.move = v.runs != '0 && count < LevelW'(Depth);
        s.take = in.trig && v.runs == RunsW'(s.move) && count + LevelW'(s.move) < LevelW'(Depth);
        s.skip = in.trig && !s.take;
        s.next.count = count;
        s.next.entered = 2'(s.move) + 2'(s.take);
        s.next.skip_pend = s.move;
      end
    end

    if (in.running && in.cyc == CycSkipWrite && q.skip_pend) begin
      s.write = 1'b1;
      s.next.skip_pend = 1'b0;
    end
    if (in.running && in.cyc == CycCapWrite && v.capture) begin
      s.write = 1'b1;
    end

    if (in.running && in.cyc == CycBusy) begin
      s.next.busy = q.count >= in.busy_level;
    end

    // FREE POINTERS
    // A skip entry holds no records, so while it is the head the pointers
    // follow the entry behind it. An entry that cannot be decoded holds them.
    if (in.resync) begin
      s.next.free = '0;
    end else if (v.head_loaded) begin
      if (v.head_clean && !v.head_skip) begin
        s.next.free = v.head_start;
      end else if (v.head_clean && v.next_loaded && v.next_clean) begin
        s.next.free = v.next_start;
      end else if (v.head_clean && v.stored == (AddrW + 1)'(1)) begin
        s.next.free = v.idle;
      end
    end else if (v.stored == '0) begin
      s.next.free = v.idle;
    end
    return s;
  endfunction

  logic [2:0][$bits(cin_t)-1:0] cin_copies;
  cin_t cin;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cin_mismatch;  // counted where the copies are made
  /* verilator lint_on UNUSEDSIGNAL */
  view_t view;
  logic [2:0][$bits(ctl_t)-1:0] ctl_d;
  logic [2:0][$bits(ctl_t)-1:0] ctl_copies;
  ctl_t ctl_q;
  logic ctl_mismatch;
  // The voted step gives the events and the assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t voted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0] move;
  logic [2:0] take;
  logic [2:0] skip;
  logic [2:0] write;
  logic [2:0] clear;
  logic [2:0] close;
  logic [2:0][EventW-1:0] number;

  logic [RunsW-1:0] runs;
  logic [EventW-1:0] moved_first;
  logic [SkipCountW-1:0] moved_count;
  logic lost;
  logic runs_mismatch;
  ptrs_t idle;
  logic capture;
  event_t captured;
  logic capture_mismatch;
  event_t entry;
  event_t head;
  logic head_loaded;
  logic head_clean;
  logic next_loaded;
  logic next_clean;
  ptrs_t next_start;
  logic [AddrW:0] stored;
  logic queue_single;
  logic queue_double;
  logic queue_mismatch;
  logic counting;
  logic release_mismatch;
  logic [CounterW-1:0] discard_d;
  sl_px_evt_t evt_d;
  sl_px_evt_t evt_q;

  // INPUT COPIES
  for (genvar k = 0; k < 3; k++) begin : g_cin
    assign cin_copies[k] = cin_t'{
            running: tick_i[k].running,
            cyc: tick_i[k].cyc,
            busy_level: rcfg_i[k].busy_level,
            resync: cmd_i[k].resync,
            trig: trig_i[k].valid,
            pop: pop_i[k],
            retire: retire_i[k]
        };
    assign clear[k] = cmd_i[k].resync;
    assign close[k] = cmd_i[k].counter_reset;
    assign number[k] = trig_i[k].number;
  end

  sl_voter #(
      .WIDTH($bits(cin_t))
  ) u_cin_vote (
      .in_i      (cin_copies),
      .out_o     (cin),
      .mismatch_o(cin_mismatch)
  );

  assign view = '{
          runs: runs,
          capture: capture,
          stored: stored,
          head_loaded: head_loaded,
          head_clean: head_clean,
          head_skip: head.skip,
          head_start: head.start,
          next_loaded: next_loaded,
          next_clean: next_clean,
          next_start: next_start,
          idle: idle
      };

  // CONTROL
  for (genvar k = 0; k < 3; k++) begin : g_step
    step_t step_k;

    assign step_k   = ctl_step(ctl_q, cin_t'(cin_copies[k]), view);
    assign ctl_d[k] = step_k.next;
    assign move[k]  = step_k.move;
    assign take[k]  = step_k.take;
    assign skip[k]  = step_k.skip;
    assign write[k] = step_k.write;
  end

  sl_tmr_reg #(
      .WIDTH($bits(ctl_t))
  ) u_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ctl_d),
      .q_o       (ctl_q),
      .copies_o  (ctl_copies),
      .mismatch_o(ctl_mismatch)
  );

  assign voted = ctl_step(ctl_q, cin, view);

  // SKIP RUNS
  sl_px_skip_runs #(
      .CFG(CFG)
  ) u_runs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .move_i       (move),
      .skip_i       (skip),
      .number_i     (number),
      .close_i      (close),
      .runs_o       (runs),
      .moved_first_o(moved_first),
      .moved_count_o(moved_count),
      .lost_o       (lost),
      .mismatch_o   (runs_mismatch)
  );

  // CAPTURE
  sl_px_capture #(
      .CFG      (CFG),
      .row_req_t(row_req_t),
      .row_rsp_t(row_rsp_t),
      .event_t  (event_t)
  ) u_capture (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tick_i    (tick_i),
      .rcfg_i    (rcfg_i),
      .clear_i   (clear),
      .take_i    (take),
      .trig_i    (trig_i),
      .row_req_o (row_req_o),
      .row_rsp_i (row_rsp_i),
      .idle_o    (idle),
      .active_o  (capture),
      .entry_o   (captured),
      .mismatch_o(capture_mismatch)
  );

  // QUEUE
  // A run entering the queue carries the free value of an empty queue in
  // this crossing, so no later start lies before it.
  always_comb begin
    entry = captured;
    if (ctl_q.skip_pend) begin
      entry = '0;
      entry.skip = 1'b1;
      entry.number = moved_first;
      entry.count = moved_count;
      entry.bx = SkipBx;
      entry.start = idle;
      entry.stop = idle;
    end
  end

  sl_px_trig_queue #(
      .CFG    (CFG),
      .event_t(event_t)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear),
      .write_i      (write),
      .entry_i      (entry),
      .pop_i        (pop_i),
      .head_o       (head),
      .head_valid_o (head_valid_o),
      .head_loaded_o(head_loaded),
      .head_clean_o (head_clean),
      .next_loaded_o(next_loaded),
      .next_clean_o (next_clean),
      .next_start_o (next_start),
      .stored_o     (stored),
      .single_o     (queue_single),
      .double_o     (queue_double),
      .mismatch_o   (queue_mismatch)
  );

  assign head_o = head;

  // OUTPUTS
  for (genvar k = 0; k < 3; k++) begin : g_free
    /* verilator lint_off UNUSEDSIGNAL */
    ctl_t ctl_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign ctl_k = ctl_t'(ctl_copies[k]);
    assign free_o[k] = ctl_k.free;
  end

  assign busy_o  = ctl_q.busy;
  assign level_o = ctl_q.count;

  // RELEASE MASK
  sl_release_mask u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .counting_o(counting),
      .mismatch_o(release_mismatch)
  );

  // EVENTS AND DISCARDS
  // Entries whose header was written are popped in the RESYNC cycle, so the
  // stored entries left are those dropped unseen.
  assign discard_d = (cin.running && cin.cyc == '0 && cin.resync) ?
      CounterW'(stored) - CounterW'(cin.pop) + CounterW'(runs) : '0;

  always_comb begin
    evt_d = '0;
    evt_d[EvSkipped] = voted.skip && !lost;
    evt_d[EvSkipLost] = voted.skip && lost;
    evt_d[EvBufSingle] = queue_single;
    evt_d[EvBufDouble] = queue_double;
    evt_d[EvTmrTrigger] = counting && (ctl_mismatch || runs_mismatch || capture_mismatch ||
        queue_mismatch || release_mismatch);
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      evt_q <= '0;
      discard_o <= '0;
    end else begin
      evt_q <= evt_d;
      discard_o <= discard_d;
    end
  end

  assign evt_o = evt_q;

  // A sticky error bit must not follow the single-copy event register, so
  // the lost trigger is also given straight from the voted step.
  assign skip_lost_o = voted.skip && lost;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NumGroups-1:0] forward;

  for (genvar g = 0; g < NumGroups; g++) begin : g_forward
    assign forward[g] = PtrW'(voted.next.free[g] - ctl_q.free[g]) <= PtrW'(CFG.mem_words);
  end

  a_evt_own_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) (evt_o & ~OwnEvents) == '0);
  a_free_forward :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !cin.resync |-> &forward);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) ctl_q.count <= LevelW'(Depth));
  a_retire_within_count :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    cin.running && cin.cyc == '0 |->
      LevelW'(cin.retire) <= ctl_q.count + LevelW'(ctl_q.entered));
  a_queue_within_count :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    LevelW'(stored) <= ctl_q.count + LevelW'(ctl_q.entered));
  a_retire_in_cycle_0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    cin.retire != '0 |-> cin.running && cin.cyc == '0);
  a_trigger_in_cycle_0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    cin.trig |-> cin.running && cin.cyc == '0 && !cin.resync);
  a_no_write_at_resync :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !(voted.write && cin.resync));
`endif

endmodule
