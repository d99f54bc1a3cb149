// First non-empty group range among the allowed groups.
module sl_px_group_scan #(
    parameter  int unsigned GROUPS = 8,
    parameter  int unsigned PTR_W  = 10,
    localparam int unsigned GroupW = $clog2(GROUPS)
) (
    input  logic [GROUPS-1:0][PTR_W-1:0] start_i,
    input  logic [GROUPS-1:0][PTR_W-1:0] stop_i,
    input  logic [GROUPS-1:0]            allow_i,
    output logic                         found_o,
    output logic [GroupW-1:0]            group_o,
    output logic [ PTR_W-1:0]            start_o
);

  logic [GROUPS-1:0] candidate;

  for (genvar g = 0; g < GROUPS; g++) begin : g_candidate
    assign candidate[g] = allow_i[g] && start_i[g] != stop_i[g];
  end

  // PRIORITY
  always_comb begin
    group_o = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (candidate[g]) begin
        group_o = GroupW'(g);
      end
    end
  end

  assign found_o = |candidate;
  assign start_o = start_i[group_o];

endmodule
