// Weight rings of the lanes of one SRAM group, with the bus load and the head parity check.
module sl_weight_ring
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    parameter int unsigned GROUP = 0,
    parameter int unsigned LANES = CFG.lanes_per_word
) (
    input  logic                                           clk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The last group has fewer lanes than a bus word carries.
    input  sl_types#(CFG)::wbus_t                          wbus_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  [LANES-1:0][WeightW-1:0] weight_o,
    output logic                                           fail_o
);

  localparam int unsigned Depth = CFG.ring_depth;
  localparam int unsigned GroupBits = $clog2(CFG.wgroups);

  logic [2:0][GroupBits:0] bus_copies;
  logic [GroupBits:0] bus_voted;
  logic load;
  logic [LANES-1:0][RingWordW-1:0] used;
  logic [LANES-1:0] head_odd;

  // Word Depth-1 is the tail, word 0 the head of the current MAC cycle
  logic [LANES-1:0][Depth-1:0][RingWordW-1:0] ring_q  /*verilator public_flat_rw*/;

  // BUS VOTE
  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign bus_copies[k] = {wbus_i.valid[k], wbus_i.group[k]};
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Bus upsets are counted by the weight store, which owns these copies.
  sl_voter #(
      .WIDTH(GroupBits + 1)
  ) u_bus_vote (
      .in_i      (bus_copies),
      .out_o     (bus_voted),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign load = bus_voted[GroupBits] && (bus_voted[GroupBits-1:0] == GroupBits'(GROUP));

  // HEAD OR BUS WORD
  for (genvar b = 0; b < LANES; b++) begin : g_lane
    assign used[b] = load ? wbus_i.word[b] : ring_q[b][0];
    assign head_odd[b] = ^ring_q[b][0];
    assign weight_o[b] = used[b][WeightW-1:0];
  end

  // A delivered word replaces the head, so its group is not checked this cycle
  assign fail_o = !load && |head_odd;

  // ROTATE
  always_ff @(posedge clk_i) begin
    for (int b = 0; b < LANES; b++) begin
      ring_q[b] <= {used[b], ring_q[b][Depth-1:1]};
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LANES >= 1 && LANES <= CFG.lanes_per_word)
    else $error("sl_weight_ring: %0d lanes do not fit one bus word", LANES);
  end

  a_used_known :
  assert property (@(posedge clk_i) !$isunknown(load));
`endif

endmodule
