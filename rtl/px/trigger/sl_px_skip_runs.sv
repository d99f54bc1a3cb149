// Skip FIFO of runs of skipped triggers, triplicated with voter feedback.
module sl_px_skip_runs
  import sl_px_pkg::*;
#(
    parameter  sl_px_cfg_t  CFG   = SL_PX_CFG,
    localparam int unsigned RunsW = $clog2(CFG.skip_runs + 1)
) (
    input  logic                              clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic [           2:0]             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [           2:0]             clear_i,        // RESYNC
    input  logic [           2:0]             move_i,         // the oldest run enters the queue
    input  logic [           2:0]             skip_i,         // a trigger is skipped
    input  logic [           2:0][EventW-1:0] number_i,
    input  logic [           2:0]             close_i,        // COUNTER_RESET
    output logic [     RunsW-1:0]             runs_o,
    output logic [    EventW-1:0]             moved_first_o,  // run that entered the queue
    output logic [SkipCountW-1:0]             moved_count_o,
    output logic                              lost_o,         // a skipped trigger found no run
    output logic                              mismatch_o
);

  localparam int unsigned Runs = CFG.skip_runs;
  localparam int unsigned IndexW = $clog2(CFG.skip_runs);
  localparam logic [SkipCountW-1:0] CountMax = '1;

  typedef struct packed {
    logic [EventW-1:0]     first;
    logic [SkipCountW-1:0] count;
  } run_t;

  typedef struct packed {
    run_t [Runs-1:0]   run;
    logic [IndexW-1:0] oldest;
    logic [RunsW-1:0]  used;
    logic              open;    // the newest run takes the next skipped trigger
    run_t              moved;
  } fifo_t;

  typedef struct packed {
    fifo_t next;
    logic  lost;
  } step_t;

  function automatic logic maj3(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  // RUN STEP
  // The oldest run leaves first, so a trigger skipped in the same cycle
  // starts a new run when the moved run was the only one.
  function automatic step_t run_step(input fifo_t q, input logic clear, input logic move,
                                     input logic skip, input logic [EventW-1:0] number,
                                     input logic close);
    step_t s;
    logic [IndexW-1:0] oldest;
    logic [RunsW-1:0] used;
    logic [IndexW-1:0] newest;
    s = '0;
    s.next = q;
    oldest = q.oldest;
    used = q.used;
    if (clear) begin
      s.next.oldest = '0;
      s.next.used   = '0;
      s.next.open   = 1'b0;
    end else begin
      if (move && used != '0) begin
        s.next.moved = q.run[oldest];
        oldest = oldest + 1'b1;
        used = used - 1'b1;
      end
      if (skip) begin
        if (used != '0 && q.open) begin
          newest = oldest + IndexW'(used - 1'b1);
          s.next.run[newest].count = q.run[newest].count + 1'b1;
          if (q.run[newest].count + 1'b1 == CountMax) begin
            s.next.open = 1'b0;
          end
        end else if (used < RunsW'(Runs)) begin
          newest = oldest + IndexW'(used);
          s.next.run[newest] = '{first: number, count: SkipCountW'(1)};
          s.next.open = 1'b1;
          used = used + 1'b1;
        end else begin
          s.lost = 1'b1;
        end
      end
      if (close) begin
        s.next.open = 1'b0;
      end
      s.next.oldest = oldest;
      s.next.used   = used;
    end
    return s;
  endfunction

  logic [2:0][$bits(fifo_t)-1:0] fifo_d;
  // Only the voted value is read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0][$bits(fifo_t)-1:0] fifo_copies;
  /* verilator lint_on UNUSEDSIGNAL */
  fifo_t fifo_q;
  // The voted step gives the lost flag, and each copy its next state.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t voted;
  /* verilator lint_on UNUSEDSIGNAL */

  // COPIES
  for (genvar k = 0; k < 3; k++) begin : g_step
    /* verilator lint_off UNUSEDSIGNAL */
    step_t step_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign step_k = run_step(fifo_q, clear_i[k], move_i[k], skip_i[k], number_i[k], close_i[k]);
    assign fifo_d[k] = step_k.next;
  end

  sl_tmr_reg #(
      .WIDTH($bits(fifo_t))
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (fifo_d),
      .q_o       (fifo_q),
      .copies_o  (fifo_copies),
      .mismatch_o(mismatch_o)
  );

  // OUTPUTS
  // Whether a trigger is lost does not depend on its number.
  assign voted = run_step(fifo_q, maj3(clear_i), maj3(move_i), maj3(skip_i), '0, maj3(close_i));

  assign runs_o = fifo_q.used;
  assign moved_first_o = fifo_q.moved.first;
  assign moved_count_o = fifo_q.moved.count;
  assign lost_o = voted.lost;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_used_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) fifo_q.used <= RunsW'(Runs));
  a_move_needs_run :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) maj3(
      move_i
  ) |-> fifo_q.used != '0);
  a_moved_not_empty :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) maj3(
      move_i
  ) |=> fifo_q.moved.count != '0);
`endif

endmodule
