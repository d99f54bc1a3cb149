// SYNC search over every rotation of the two-word link window.
module sl_sync_search
  import sl_pkg::*;
#(
    localparam int unsigned RotW = $clog2(LinkW)
) (
    input  logic [2*LinkW-2:0] window_i,   // top bit of the window is in no rotation
    output logic               hit_o,
    output logic [   RotW-1:0] rotation_o
);

  logic [LinkW-1:0] match;

  // COMPARE
  for (genvar r = 0; r < LinkW; r++) begin : g_rot
    assign match[r] = window_i[r+:LinkW] == SyncWord;
  end

  // LOWEST ROTATION
  always_comb begin
    rotation_o = '0;
    for (int r = LinkW - 1; r >= 0; r--) begin
      if (match[r]) begin
        rotation_o = RotW'(unsigned'(r));
      end
    end
  end

  assign hit_o = |match;

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    a_hit_word : assert final (!hit_o || window_i[{1'b0, rotation_o}+:LinkW] == SyncWord);
  end
`endif

endmodule
