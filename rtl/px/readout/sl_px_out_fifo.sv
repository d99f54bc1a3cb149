// Output FIFO of event words with SEC-DED, its link stage and the retire count.
module sl_px_out_fifo
  import sl_px_pkg::*;
#(
    parameter  sl_px_cfg_t  CFG     = SL_PX_CFG,
    localparam int unsigned FillW   = $clog2(CFG.out_fifo_depth + 1),
    localparam int unsigned DataW   = WordW + 1,                       // word and last-trailer mark
    localparam int unsigned RetireW = 2
) (
    input  logic                                             clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic        [                  2:0]              rst_ni,
    input  logic                                             rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sl_px_tick_t [                  2:0]              tick_i,
    input  logic        [                  2:0][        1:0] write_i,       // words in this cycle
    input  logic        [                  1:0][  DataW-1:0] wdata_i,       // in order
    output logic        [            FillW-1:0]              level_o,
    output logic        [CFG.num_out_links-1:0][  WordW-1:0] out_data_o,
    output logic                                             out_strobe_o,
    output logic        [                  2:0][RetireW-1:0] retire_o,
    output logic                                             single_o,
    output logic                                             double_o,
    output logic                                             mismatch_o
);

  localparam int unsigned Depth = CFG.out_fifo_depth;
  localparam int unsigned Links = CFG.num_out_links;
  localparam int unsigned AddrW = $clog2(CFG.out_fifo_depth);
  localparam int unsigned CodeW = DataW + sl_prim_pkg::sl_ecc_bits(DataW);
  localparam logic [CycleW-1:0] LastCyc = CycleW'(CFG.slot_cycles - 1);

  typedef struct packed {
    logic [AddrW:0]     wr_ptr;
    logic [AddrW:0]     rd_ptr;
    logic               strobe;
    logic [RetireW-1:0] retire;
  } ptr_t;

  typedef struct packed {
    logic              running;
    logic [CycleW-1:0] cyc;
    logic [1:0]        write;
  } cin_t;

  logic [2:0][$bits(cin_t)-1:0] cin_copies;
  cin_t cin;
  /* verilator lint_off UNUSEDSIGNAL */
  logic cin_mismatch;  // counted where the copies are made
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0][$bits(ptr_t)-1:0] ptr_d;
  logic [2:0][$bits(ptr_t)-1:0] ptr_copies;
  ptr_t ptr_q;
  logic [FillW-1:0] level;
  logic [FillW-1:0] take;  // words sent at this strobe
  logic [RetireW-1:0] marks;
  logic snapshot;

  logic [1:0][CodeW-1:0] wcode;
  logic [CodeW-1:0] mem_q[Depth];
  logic [Links-1:0][DataW-1:0] rdata;
  logic [Links-1:0] rsingle;
  logic [Links-1:0] rdouble;
  logic [Links-1:0][WordW-1:0] out_d;

  assign level = ptr_q.wr_ptr - ptr_q.rd_ptr;
  assign take  = (level > FillW'(Links)) ? FillW'(Links) : level;

  // POINTERS
  for (genvar k = 0; k < 3; k++) begin : g_step
    cin_t cin_k;
    ptr_t step_k;

    assign cin_k = '{running: tick_i[k].running, cyc: tick_i[k].cyc, write: write_i[k]};
    assign cin_copies[k] = cin_k;

    always_comb begin
      step_k = ptr_q;
      step_k.wr_ptr = ptr_q.wr_ptr + (AddrW + 1)'(cin_k.write);
      step_k.strobe = 1'b0;
      step_k.retire = '0;
      if (cin_k.running && cin_k.cyc == LastCyc) begin
        step_k.rd_ptr = ptr_q.rd_ptr + (AddrW + 1)'(take);
        step_k.strobe = 1'b1;
        step_k.retire = marks;
      end
    end

    assign ptr_d[k] = step_k;
  end

  sl_voter #(
      .WIDTH($bits(cin_t))
  ) u_cin_vote (
      .in_i      (cin_copies),
      .out_o     (cin),
      .mismatch_o(cin_mismatch)
  );

  sl_tmr_reg #(
      .WIDTH($bits(ptr_t))
  ) u_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (ptr_d),
      .q_o       (ptr_q),
      .copies_o  (ptr_copies),
      .mismatch_o(mismatch_o)
  );

  // STORAGE
  for (genvar w = 0; w < 2; w++) begin : g_enc
    sl_secded_enc #(
        .DATA_W(DataW)
    ) u_enc (
        .data_i(wdata_i[w]),
        .code_o(wcode[w])
    );
  end

  always_ff @(posedge clk_i) begin
    if (cin.write != '0) begin
      mem_q[AddrW'(ptr_q.wr_ptr)] <= wcode[0];
    end
    if (cin.write == 2'd2) begin
      mem_q[AddrW'(ptr_q.wr_ptr+1'b1)] <= wcode[1];
    end
  end

  // LINK STAGE
  // The four oldest words are decoded in the last cycle and leave with the
  // strobe. Links beyond the FIFO level carry IDLE.
  assign snapshot = cin.running && cin.cyc == LastCyc;

  for (genvar j = 0; j < Links; j++) begin : g_link
    sl_secded_dec #(
        .DATA_W(DataW)
    ) u_dec (
        .code_i  (mem_q[AddrW'(ptr_q.rd_ptr+(AddrW+1)'(j))]),
        .data_o  (rdata[j]),
        .single_o(rsingle[j]),
        .double_o(rdouble[j])
    );

    assign out_d[j] = (FillW'(j) < take) ? rdata[j][WordW-1:0] : IdleWord;
  end

  always_comb begin
    marks = '0;
    for (int j = 0; j < Links; j++) begin
      if (FillW'(j) < take && rdata[j][WordW]) begin
        marks = marks + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      out_data_o <= '0;
    end else if (snapshot) begin
      out_data_o <= out_d;
    end
  end

  always_comb begin
    single_o = 1'b0;
    double_o = 1'b0;
    for (int j = 0; j < Links; j++) begin
      if (snapshot && FillW'(j) < take) begin
        single_o = single_o || rsingle[j];
        double_o = double_o || rdouble[j];
      end
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_retire
    /* verilator lint_off UNUSEDSIGNAL */
    ptr_t ptr_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign ptr_k = ptr_t'(ptr_copies[k]);
    assign retire_o[k] = ptr_k.retire;
  end

  assign level_o = level;
  assign out_strobe_o = ptr_q.strobe;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Depth == 2 ** AddrW && Links == 4)
    else $error("sl_px_out_fifo: a power-of-two depth and four links");
  end

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    level + FillW'(cin.write) <= FillW'(Depth));
  a_level_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) level <= FillW'(Depth));
  a_strobe_cycle_0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    out_strobe_o |-> cin.running && cin.cyc == '0);
  a_words_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) snapshot |-> !$isunknown(out_d));
`endif

endmodule
