// Carry-save adder tree of 3:2 compressors.
module sl_csa_tree #(
    parameter int unsigned NUM_IN  = 9,
    parameter int unsigned NUM_OUT = 2,
    parameter int unsigned WIDTH   = 32
) (
    input  logic [ NUM_IN-1:0][WIDTH-1:0] rows_i,
    output logic [NUM_OUT-1:0][WIDTH-1:0] rows_o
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
    while (rows > NUM_OUT && rows > 2) begin
      rows = reduced(rows);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = level_count();

  // LEVELS
  // Carries out of the top bit are dropped, so the output rows add up to the
  // input rows modulo 2^WIDTH. Signed rows must be sign-extended to WIDTH first.
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Rows = rows_at(l);

    logic [Rows-1:0][WIDTH-1:0] rows;

    if (l == 0) begin : g_input
      assign rows = rows_i;
    end else begin : g_adders
      localparam int unsigned PrevRows = rows_at(l - 1);
      localparam int unsigned Groups = PrevRows / 3;

      for (genvar g = 0; g < Groups; g++) begin : g_group
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;

        assign a = g_level[l-1].rows[3*g];
        assign b = g_level[l-1].rows[3*g+1];
        assign c = g_level[l-1].rows[3*g+2];
        assign rows[2*g] = a ^ b ^ c;
        assign rows[2*g+1] = ((a & b) | (b & c) | (a & c)) << 1;
      end

      for (genvar p = 0; p < PrevRows % 3; p++) begin : g_pass
        assign rows[2*Groups+p] = g_level[l-1].rows[3*Groups+p];
      end
    end
  end

  assign rows_o = g_level[Levels].rows;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (rows_at(Levels) == NUM_OUT)
    else $error("sl_csa_tree: %0d inputs do not reduce to exactly %0d rows", NUM_IN, NUM_OUT);
  end
`endif

endmodule
