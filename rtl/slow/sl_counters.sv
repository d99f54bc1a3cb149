// Saturating upset counters, one per event index, triplicated with voter feedback.
module sl_counters
  import sl_pkg::*;
(
    input  logic                                  clk_i,
    input  logic    [          2:0]               rst_ni,
    input  sl_evt_t                               evt_i,
    input  logic                                  clear_i,
    output logic    [NumEvents-1:0][CounterW-1:0] count_o,
    output logic                                  mismatch_o
);

  localparam logic [CounterW-1:0] CountMax = '1;

  logic [NumEvents-1:0][CounterW-1:0] count_q;
  logic [NumEvents-1:0][CounterW-1:0] count_d;

  // NEXT COUNT
  // The clear wins over an event in the same cycle.
  always_comb begin
    for (int i = 0; i < NumEvents; i++) begin
      if (clear_i) begin
        count_d[i] = '0;
      end else if (evt_i[i] && count_q[i] != CountMax) begin
        count_d[i] = count_q[i] + 1'b1;
      end else begin
        count_d[i] = count_q[i];
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      (NumEvents * CounterW),
      .RESET_VALUE('0)
  ) u_count (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{count_d}}),
      .q_o       (count_q),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign count_o = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_clear :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) clear_i |=> count_q == '0);
  for (genvar i = 0; i < NumEvents; i++) begin : g_assert
    a_no_wrap :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      !clear_i && count_q[i] == CountMax |=> count_q[i] == CountMax);
  end
`endif

endmodule
