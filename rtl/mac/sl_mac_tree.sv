// Signed sum of product rows through a 3:2 carry-save tree and one carry-propagate add.
module sl_mac_tree #(
    parameter int unsigned NUM_IN = 9,
    parameter int unsigned IN_W   = 14,
    parameter int unsigned SUM_W  = 18
) (
    input  logic [NUM_IN-1:0][IN_W-1:0] rows_i,  // two's complement
    output logic [ SUM_W-1:0]           sum_o
);

  // Rows left after one level of full adders
  function automatic int unsigned reduced(input int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int unsigned rows_at(input int unsigned level);
    int unsigned rows;
    rows = NUM_IN;
    for (int unsigned l = 0; l < level; l++) begin
      rows = reduced(rows);
    end
    return rows;
  endfunction

  function automatic int unsigned level_count();
    int unsigned rows;
    int unsigned levels;
    rows   = NUM_IN;
    levels = 0;
    while (rows > 2) begin
      rows = reduced(rows);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  // CARRY-SAVE LEVELS
  // Rows are sign-extended to the sum width and reduced modulo 2^SUM_W,
  // which is exact because the true sum fits.
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Rows = rows_at(l);

    logic [Rows-1:0][SUM_W-1:0] rows;

    if (l == 0) begin : g_input
      for (genvar r = 0; r < NUM_IN; r++) begin : g_row
        assign rows[r] = SUM_W'($signed(rows_i[r]));
      end
    end else begin : g_adders
      localparam int unsigned PrevRows = rows_at(l - 1);
      localparam int unsigned Triples = PrevRows / 3;

      for (genvar g = 0; g < Triples; g++) begin : g_full_add
        logic [SUM_W-1:0] a;
        logic [SUM_W-1:0] b;
        logic [SUM_W-1:0] c;

        assign a = g_level[l-1].rows[3*g];
        assign b = g_level[l-1].rows[3*g+1];
        assign c = g_level[l-1].rows[3*g+2];
        assign rows[2*g] = a ^ b ^ c;
        assign rows[2*g+1] = {
          (a[SUM_W-2:0] & b[SUM_W-2:0]) | (b[SUM_W-2:0] & c[SUM_W-2:0])
            | (a[SUM_W-2:0] & c[SUM_W-2:0]),
          1'b0
        };
      end

      for (genvar p = 0; p < PrevRows % 3; p++) begin : g_pass
        assign rows[2*Triples+p] = g_level[l-1].rows[3*Triples+p];
      end
    end
  end

  // CARRY-PROPAGATE ADD
  assign sum_o = g_level[Levels].rows[0] + g_level[Levels].rows[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (NUM_IN >= 2 && SUM_W > IN_W)
    else $error("sl_mac_tree: %0d rows of %0d bits into %0d bits", NUM_IN, IN_W, SUM_W);
  end
`endif

endmodule
