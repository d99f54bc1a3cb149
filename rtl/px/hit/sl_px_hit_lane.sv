// One drain lane: port encoding, acceptance checks, address reservation, input FIFO and writer.
module sl_px_hit_lane
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter int unsigned GROUP = 0,
    parameter type mem_wr_t = sl_px_mem_wr_t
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
    input sl_px_close_t [2:0] close_i,
    input logic [2:0][PtrW-1:0] free_i,
    input logic hit_valid_i,
    input logic [HitW-1:0] hit_data_i,
    output logic hit_ready_o,
    output logic [CountW-1:0] count_o,
    output logic lost_o,
    output logic bad_o,  // the count was lost to a double error
    output mem_wr_t mem_wr_o,
    output logic [PtrW-1:0] held_o,  // records a RESYNC would discard
    output logic late_o,
    output logic order_o,
    output logic full_o,
    output logic single_o,
    output logic double_o,
    output logic mismatch_o
);

  localparam int unsigned FifoDepth = CFG.in_fifo_depth;
  localparam int unsigned FifoAw = $clog2(FifoDepth);
  localparam logic [PtrW-1:0] MemWords = PtrW'(CFG.mem_words);
  localparam logic [CycleW-1:0] CycClear = 3'd5;  // clear of the next crossing's count entry
  localparam logic [HitCodeW-1:0] Poison = HitCodeW'(3);  // two flipped bits read as a double error
  localparam int unsigned VoteW = $bits(sl_px_tick_t) + $bits(sl_px_close_t) + 1 + PtrW;

  typedef struct packed {
    logic           valid;
    logic           masked;
    logic           late;
    logic           bad;     // double error in the port register
    logic [TsW-1:0] ts;
  } check_t;

  typedef struct packed {
    logic              valid;
    logic              lost;   // dropped for a full memory, else accepted
    logic [SlotAw-1:0] slot;
  } update_t;

  typedef struct packed {
    logic            taken;      // record in the port register
    check_t          check;
    logic            last_open;  // u is valid and its crossing not yet closed
    logic [TsW-1:0]  last_ts;    // u
    logic [PtrW-1:0] reserve;
    logic [PtrW-1:0] write;
    logic            staged;     // record staged for the write slot
    update_t         update;
    logic            ready;      // hit_ready, one cycle ahead
  } lane_t;

  typedef struct packed {
    logic accept;
    logic late;
    logic order;
    logic full;
    logic overflow;
  } verdict_t;

  lane_t [2:0] lane_d;
  lane_t lane_q;
  logic lane_mismatch;
  verdict_t [2:0] verdict;
  logic [2:0] stage_copy;

  /* verilator lint_off UNUSEDSIGNAL */
  sl_px_tick_t tick;  // since is read per copy only
  /* verilator lint_on UNUSEDSIGNAL */
  sl_px_close_t close;
  logic resync;
  logic [PtrW-1:0] free;
  logic [2:0][VoteW-1:0] vote_copies;
  /* verilator lint_off UNUSEDSIGNAL */
  logic input_mismatch;  // counted by the sender
  /* verilator lint_on UNUSEDSIGNAL */

  logic take;
  logic ready_q;
  logic [HitCodeW-1:0] port_code;
  logic [HitCodeW-1:0] port_code_q;
  sl_px_hit_t port_hit;
  logic port_single;
  logic port_double;
  logic [HitCodeW-1:0] check_code;
  logic [HitCodeW-1:0] check_code_q;

  logic push;
  logic stage;
  logic [HitCodeW-1:0] fifo_code;
  sl_px_hit_t fifo_hit;
  logic fifo_single;
  logic fifo_double;
  logic [HitCodeW-1:0] fifo_fresh;
  logic [HitCodeW-1:0] stage_code_q;
  logic slot_write;

  logic [PtrW-1:0] occupancy;
  logic [PtrW-1:0] held;

  logic close_read;
  logic clear;
  logic [SlotAw-1:0] clear_slot;
  logic update_single;
  logic update_double;
  logic hold_single;
  logic hold_double;
  logic hold_check;
  logic update_check;

  function automatic logic majority(input logic [2:0] bits);
    return (bits[0] & bits[1]) | (bits[1] & bits[2]) | (bits[0] & bits[2]);
  endfunction

  // VOTED INPUTS
  // The shared datapath follows the voted inputs, each control copy its own.
  for (genvar k = 0; k < 3; k++) begin : g_inputs
    assign vote_copies[k] = {tick_i[k], close_i[k], cmd_i[k].resync, free_i[k]};
  end

  sl_voter #(
      .WIDTH(VoteW)
  ) u_input_vote (
      .in_i      (vote_copies),
      .out_o     ({tick, close, resync, free}),
      .mismatch_o(input_mismatch)
  );

  // PORT REGISTER
  // The record is encoded before its first flop and is never held decoded.
  assign take = hit_valid_i && ready_q;

  sl_secded_enc #(
      .DATA_W(HitW)
  ) u_port_enc (
      .data_i(hit_data_i),
      .code_o(port_code)
  );

  always_ff @(posedge clk_i) begin
    if (take) begin
      port_code_q <= port_code;
    end
  end

  // CHECK STAGE
  sl_secded_dec #(
      .DATA_W(HitW)
  ) u_port_dec (
      .code_i  (port_code_q),
      .data_o  (port_hit),
      .single_o(port_single),
      .double_o(port_double)
  );

  sl_secded_enc #(
      .DATA_W(HitW)
  ) u_check_enc (
      .data_i(port_hit),
      .code_o(check_code)
  );

  always_ff @(posedge clk_i) begin
    if (lane_q.taken) begin
      check_code_q <= check_code;
    end
  end

  // CONTROL COPIES
  // The port register holds a record taken one cycle earlier and the check
  // register one taken two cycles earlier, so in the first cycles of a
  // crossing their crossing is the previous one.
  for (genvar k = 0; k < 3; k++) begin : g_copy
    logic [TsW-1:0] port_seq;
    logic [SinceW-1:0] port_since;
    logic [TsW-1:0] port_age;
    logic [TsW-1:0] check_seq;
    logic [TsW-1:0] check_age;
    logic [TsW-1:0] last_age;
    logic [TsW-1:0] last_age_now;
    logic [TsW-1:0] drain;
    logic [PtrW-1:0] used;
    logic open;
    logic judged;
    logic order;
    logic full;
    logic room;
    logic write_cycle;
    logic stage_cycle;
    logic slot_write_k;
    logic [PtrW-1:0] held_next_k;
    verdict_t judge;
    lane_t next;

    assign drain = TsW'(rcfg_i[k].drain);

    // acceptance
    assign check_seq = tick_i[k].seq - TsW'(tick_i[k].cyc < CycleW'(2));
    assign check_age = check_seq - lane_q.check.ts;
    assign last_age = check_seq - lane_q.last_ts;
    assign open = lane_q.last_open && last_age <= drain;
    assign order = open && check_age > last_age;
    assign used = lane_q.reserve - free_i[k];
    assign full = used >= MemWords;
    assign room = lane_q.reserve - lane_q.write < PtrW'(FifoDepth);
    assign judged = lane_q.check.valid && !cmd_i[k].resync && !lane_q.check.masked &&
        !lane_q.check.bad;

    assign judge = '{
            late: judged && lane_q.check.late,
            order: judged && !lane_q.check.late && order,
            full: judged && !lane_q.check.late && !order && full,
            overflow: judged && !lane_q.check.late && !order && !full && !room,
            accept: judged && !lane_q.check.late && !order && !full && room
        };
    assign verdict[k] = judge;

    // age at the port register
    assign port_seq = tick_i[k].seq - TsW'(tick_i[k].cyc == '0);
    assign port_since = (tick_i[k].cyc == '0 && tick_i[k].since != '0) ?
        tick_i[k].since - 1'b1 : tick_i[k].since;
    assign port_age = port_seq - port_hit.ts;

    // writer
    assign write_cycle = tick_i[k].running && !tick_i[k].cyc[0];
    assign stage_cycle = tick_i[k].running && tick_i[k].cyc[0];
    assign stage_copy[k] = stage_cycle && !cmd_i[k].resync && lane_q.reserve != lane_q.write;

    // ready
    // A single ready flop could drop a record at age D that several events
    // hold, or let a ninth one in, so ready is kept with the lane state.
    assign slot_write_k = lane_q.staged && write_cycle && !cmd_i[k].resync;
    assign held_next_k = held + PtrW'(take) - PtrW'(slot_write_k);

    // The mark ends the order check once u is closed, so that after a quiet
    // spell of 512 crossings or more an old u cannot look recent mod 512.
    assign last_age_now = tick_i[k].seq - lane_q.last_ts;

    always_comb begin
      next = lane_q;

      next.taken = take;
      next.check = '{
          valid: lane_q.taken && !cmd_i[k].resync,
          masked: !rcfg_i[k].group_mask[GROUP],
          late: port_age > drain || SinceW'(port_age) > port_since,
          bad: port_double,
          ts: port_hit.ts
      };

      if (lane_q.last_open && last_age_now > drain) begin
        next.last_open = 1'b0;
      end
      if (judge.accept) begin
        next.last_open = 1'b1;
        next.last_ts   = lane_q.check.ts;
        next.reserve   = lane_q.reserve + 1'b1;
      end

      next.update = '{
          valid: judge.accept || judge.full,
          lost: judge.full,
          slot: lane_q.check.ts[SlotAw-1:0]
      };

      if (stage_cycle) begin
        next.staged = lane_q.reserve != lane_q.write;
      end else begin
        next.staged = 1'b0;
        if (write_cycle && lane_q.staged) begin
          next.write = lane_q.write + 1'b1;
        end
      end

      next.ready = tick_i[k].running && (cmd_i[k].resync || held_next_k < PtrW'(FifoDepth));

      if (cmd_i[k].resync) begin
        next.last_open = 1'b0;
        next.reserve = '0;
        next.write = '0;
        next.staged = 1'b0;
      end
    end

    assign lane_d[k] = next;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Every copy's next value is built from the voted state.
  sl_tmr_reg #(
      .WIDTH($bits(lane_t))
  ) u_lane (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (lane_d),
      .q_o       (lane_q),
      .copies_o  (),
      .mismatch_o(lane_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // INPUT FIFO
  // Slots are indexed by the reservation and write pointers, so the address
  // of the record at the head is the write pointer.
  assign push = majority({verdict[2].accept, verdict[1].accept, verdict[0].accept});

  sl_px_flop_array #(
      .WORDS    (FifoDepth),
      .WIDTH    (HitCodeW),
      .NUM_WRITE(1),
      .NUM_READ (1)
  ) u_fifo (
      .clk_i  (clk_i),
      .we_i   (push),
      .waddr_i(lane_q.reserve[FifoAw-1:0]),
      .wdata_i(check_code_q),
      .raddr_i(lane_q.write[FifoAw-1:0]),
      .rdata_o(fifo_code)
  );

  // WRITER
  // The record is corrected and encoded again on its way to the memory. A
  // double error is poisoned instead of skipped, so the reserved address
  // never keeps an older record that would read as valid.
  sl_secded_dec #(
      .DATA_W(HitW)
  ) u_fifo_dec (
      .code_i  (fifo_code),
      .data_o  (fifo_hit),
      .single_o(fifo_single),
      .double_o(fifo_double)
  );

  sl_secded_enc #(
      .DATA_W(HitW)
  ) u_fifo_enc (
      .data_i(fifo_hit),
      .code_o(fifo_fresh)
  );

  assign stage = majority(stage_copy);

  always_ff @(posedge clk_i) begin
    if (stage) begin
      stage_code_q <= fifo_double ? fifo_fresh ^ Poison : fifo_fresh;
    end
  end

  assign slot_write = lane_q.staged && tick.running && !tick.cyc[0] && !resync;

  always_comb begin
    mem_wr_o = '0;
    mem_wr_o.valid = slot_write;
    mem_wr_o.addr = lane_q.write[MemAw-1:0];
    mem_wr_o.code = stage_code_q;
  end

  // READY
  // Records in the check stages hold FIFO space, so the FIFO cannot
  // overflow, and the ready copies look one cycle ahead.
  assign occupancy = lane_q.reserve - lane_q.write;
  assign held = occupancy + PtrW'(lane_q.taken) + PtrW'(lane_q.check.valid);
  assign ready_q = lane_q.ready;
  assign hit_ready_o = ready_q;
  assign held_o = lane_q.reserve - free + PtrW'(lane_q.taken) + PtrW'(lane_q.check.valid);

  // RECORD COUNTS
  // Entry c + 1 is cleared in every crossing c, before any record can reach
  // it, and the closing read clears entry b. Before the first slot entry 0 is
  // cleared, the first slot being crossing 0.
  assign close_read = tick.running && tick.cyc == CycCloseRead && close.valid;
  assign clear = !tick.running || tick.cyc == CycClear;
  assign clear_slot = tick.running ? SlotAw'(tick.seq + 1'b1) : SlotAw'(tick.seq);
  assign update_check = lane_q.update.valid && !resync;

  sl_px_hit_count #(
      .CFG(CFG)
  ) u_count (
      .clk_i          (clk_i),
      .update_i       (update_check),
      .update_lost_i  (lane_q.update.lost),
      .update_slot_i  (lane_q.update.slot),
      .close_i        (close_read),
      .close_slot_i   (close.row[SlotAw-1:0]),
      .clear_i        (clear),
      .clear_slot_i   (clear_slot),
      .count_o        (count_o),
      .lost_o         (lost_o),
      .bad_o          (bad_o),
      .update_single_o(update_single),
      .update_double_o(update_double),
      .hold_single_o  (hold_single),
      .hold_double_o  (hold_double)
  );

  // EVENTS
  assign hold_check = tick.running && tick.cyc == CycCloseValid && close.valid;

  assign late_o = majority({verdict[2].late, verdict[1].late, verdict[0].late});
  assign order_o = majority({verdict[2].order, verdict[1].order, verdict[0].order});
  assign full_o = majority({verdict[2].full, verdict[1].full, verdict[0].full});
  assign single_o = (lane_q.taken && port_single) || (stage && fifo_single) ||
      (update_check && update_single) || (hold_check && hold_single);
  assign double_o = (lane_q.taken && port_double) || (stage && fifo_double) ||
      (update_check && update_double) || (hold_check && hold_double) ||
      majority(
      {verdict[2].overflow, verdict[1].overflow, verdict[0].overflow}
  );
  assign mismatch_o = lane_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PtrW-1:0] closing_q;  // closing pointer rebuilt from the presented counts

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      closing_q <= '0;
    end else if (resync) begin
      closing_q <= '0;
    end else if (hold_check) begin
      closing_q <= closing_q + PtrW'(count_o);
    end
  end

  initial begin
    assert (FifoDepth == 2 ** FifoAw && CFG.count_slots == 2 ** SlotAw &&
            CFG.count_slots >= DrainMax + 3 &&
            CFG.mem_words == 2 ** MemAw && CFG.slot_cycles == 2 ** CycleW)
    else $error("sl_px_hit_lane: configuration outside the lane's design");
  end

  a_fifo_bound :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    lane_q.reserve - lane_q.write <= PtrW'(FifoDepth));
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    lane_q.check.valid |-> lane_q.reserve - lane_q.write < PtrW'(FifoDepth));
  a_reserve_bound :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    lane_q.reserve - free <= MemWords);
  a_free_behind_write :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) lane_q.write - free <= MemWords);
  a_closing_behind_reserve :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    lane_q.reserve - closing_q <= MemWords);
  a_free_forward :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !resync |=> free - $past(
      free
  ) <= MemWords);
  a_reserve_forward :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    !resync |=> lane_q.reserve - $past(
      lane_q.reserve
  ) <= PtrW'(1));
  a_write_forward :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !resync |=> lane_q.write - $past(
      lane_q.write
  ) <= PtrW'(1));
  a_write_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) mem_wr_o.valid |-> !tick.cyc[0]);
  a_ready_running :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) hit_ready_o |-> tick.running);

  // A record taken in cycle 7 of crossing b + D updates entry b in cycle 2
  // of the closing crossing, before the read in cycle 3.
  a_close_after_updates :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    tick.running && close.valid && tick.cyc >= CycCloseRead && update_check |->
      lane_q.update.slot != close.row[SlotAw-1:0]);
  a_no_update_of_closed :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    tick.running && close.valid && tick.cyc >= CycCloseRead && lane_q.check.valid |->
      lane_q.check.late || lane_q.check.bad || lane_q.check.ts != close.row);
`endif

endmodule
