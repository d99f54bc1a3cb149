// Saturating event and discard counters, triplicated with voter feedback.
module sl_px_counters
  import sl_px_pkg::*;
(
    input  logic                                       clk_i,
    input  logic       [            2:0]               rst_ni,
    input  sl_px_evt_t                                 evt_i,
    input  logic       [   CounterW-1:0]               discard_hits_i,     // added in every cycle
    input  logic       [   CounterW-1:0]               discard_entries_i,
    input  logic                                       clear_i,
    output logic       [NumCounters-1:0][CounterW-1:0] count_o,
    output logic                                       mismatch_o
);

  localparam logic [CounterW-1:0] CountMax = '1;

  logic [NumCounters-1:0][CounterW-1:0] count_q;
  logic [NumCounters-1:0][CounterW-1:0] count_d;

  // Saturating sum
  function automatic logic [CounterW-1:0] add_sat(input logic [CounterW-1:0] count,
                                                  input logic [CounterW-1:0] amount);
    logic [CounterW:0] sum;
    sum = {1'b0, count} + {1'b0, amount};
    return sum[CounterW] ? CountMax : sum[CounterW-1:0];
  endfunction

  // NEXT COUNT
  // The clear wins over an event in the same cycle.
  always_comb begin
    for (int i = 0; i < NumEvents; i++) begin
      count_d[i] = add_sat(count_q[i], CounterW'(evt_i[i]));
    end
    count_d[CntDiscardedHits] = add_sat(count_q[CntDiscardedHits], discard_hits_i);
    count_d[CntDiscardedEntries] = add_sat(count_q[CntDiscardedEntries], discard_entries_i);
    if (clear_i) begin
      count_d = '0;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH(NumCounters * CounterW)
  ) u_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: count_d}),
      .q_o       (count_q),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CntDiscardedHits == NumEvents && CntDiscardedEntries == NumEvents + 1)
    else $error("sl_px_counters: the two discard counters follow the event counters");
  end

  a_clear :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) clear_i |=> count_q == '0);
  for (genvar i = 0; i < NumCounters; i++) begin : g_assert
    a_no_wrap :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      !clear_i && count_q[i] == CountMax |=> count_q[i] == CountMax);
    a_no_decrease :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      !clear_i |=> count_q[i] >= $past(
        count_q[i]
    ));
  end
`endif

endmodule
