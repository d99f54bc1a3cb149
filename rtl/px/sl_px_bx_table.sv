// BX table: closing pointers per group and one SEC-DED row of end pointers per crossing.
module sl_px_bx_table
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type counts_t = sl_px_counts_t,
    parameter type row_req_t = sl_px_row_req_t,
    parameter type row_rsp_t = sl_px_row_rsp_t
) (
    input  logic                   clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic         [    2:0] rst_ni,
    input  logic                   rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sl_px_tick_t  [    2:0] tick_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_px_rcfg_t  [    2:0] rcfg_i,        // checked against the closing row only
    /* verilator lint_on UNUSEDSIGNAL */
    input  sl_px_cmd_t   [    2:0] cmd_i,
    input  sl_px_close_t [    2:0] close_i,
    input  logic         [BxW-1:0] close_bx_i,
    input  counts_t                counts_i,
    input  row_req_t               row_req_i,
    output row_rsp_t               row_rsp_o,
    output logic                   lost_count_o,  // a count was lost to a double error, voted
    output sl_px_evt_t             evt_o
);

  localparam int unsigned Groups = CFG.num_groups;
  localparam int unsigned RowCodeW = RowDataW + sl_prim_pkg::sl_ecc_bits(RowDataW);
  localparam logic [CycleW-1:0] CycLastRead = CycTableWrite - 1'b1;
  localparam sl_px_evt_t OwnEvents = (sl_px_evt_t'(1) << EvBufSingle) |
      (sl_px_evt_t'(1) << EvBufDouble) | (sl_px_evt_t'(1) << EvTmrTable);

  typedef struct packed {
    logic [NumGroups-1:0][PtrW-1:0] closing;
    logic                           suspect;       // a count was lost since the start
    logic                           lost_count;    // one was lost in the previous cycle
    logic                           read;          // row request in the macro
    logic                           read_bank;
    logic                           read_written;
    logic                           rsp;           // row on the macro outputs, registered
    logic                           rsp_written;
  } table_t;

  table_t [2:0] table_d;
  table_t table_q;
  logic table_mismatch;

  localparam int unsigned VoteW = CycleW + 1 + $bits(sl_px_close_t);

  logic [2:0][VoteW-1:0] vote_copies;
  logic running;
  logic [CycleW-1:0] cyc;
  sl_px_close_t close;
  /* verilator lint_off UNUSEDSIGNAL */
  logic input_mismatch;  // counted by the sender
  /* verilator lint_on UNUSEDSIGNAL */

  logic write;
  logic read;
  sl_px_row_t wrow;
  logic [RowCodeW-1:0] wcode;
  logic [RowCodeW-1:0] rcode;
  logic [RowCodeW-1:0] rsp_code_q;
  sl_px_row_t rsp_row;
  logic rsp_single;
  logic rsp_double;
  logic counting;
  logic release_mismatch;
  sl_px_evt_t evt_d;
  sl_px_evt_t evt_q;

  // VOTED INPUTS
  for (genvar k = 0; k < 3; k++) begin : g_inputs
    assign vote_copies[k] = {tick_i[k].running, tick_i[k].cyc, close_i[k]};
  end

  sl_voter #(
      .WIDTH(VoteW)
  ) u_input_vote (
      .in_i      (vote_copies),
      .out_o     ({running, cyc, close}),
      .mismatch_o(input_mismatch)
  );

  // PORT SCHEDULE
  // The closing write owns cycle 6. A read asked for in that cycle would
  // break the schedule and is dropped.
  assign write = running && cyc == CycTableWrite && close.valid;
  assign read  = row_req_i.valid && !write;

  // CLOSER AND READ PIPELINE
  for (genvar k = 0; k < 3; k++) begin : g_copy
    logic advance;
    logic counts_used;
    logic [TsW-1:0] age;
    table_t next;

    assign advance = tick_i[k].running && tick_i[k].cyc == CycCloseValid && close_i[k].valid;
    assign counts_used = tick_i[k].running && close_i[k].valid &&
        tick_i[k].cyc >= CycCloseValid && tick_i[k].cyc <= CycTableWrite;

    // A row is written at the closing of its crossing, so among the rows
    // the trigger unit asks for, those at or after the start are written.
    assign age = tick_i[k].seq - row_req_i.row;

    always_comb begin
      next = table_q;
      for (int g = 0; g < NumGroups; g++) begin
        if (cmd_i[k].resync) begin
          next.closing[g] = '0;
        end else if (advance) begin
          next.closing[g] = table_q.closing[g] + PtrW'(counts_i.count[g]);
        end
      end
      // LOST COUNTS
      // The lanes give a count lost to a double error as zero, so from then
      // on every row is marked and no event trusts its range.
      next.lost_count = counts_used && (|counts_i.bad);
      if (cmd_i[k].resync) begin
        next.suspect = 1'b0;
      end else if (next.lost_count) begin
        next.suspect = 1'b1;
      end

      next.read = read;
      next.read_bank = row_req_i.row[TsW-1];
      next.read_written = SinceW'(age) <= tick_i[k].since;
      next.rsp = table_q.read;
      next.rsp_written = table_q.read_written;
    end

    assign table_d[k] = next;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Every copy's next value is built from the voted state.
  sl_tmr_reg #(
      .WIDTH($bits(table_t))
  ) u_table (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (table_d),
      .q_o       (table_q),
      .copies_o  (),
      .mismatch_o(table_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ROW STORAGE
  assign wrow = '{
          ends: table_q.closing,
          lost: counts_i.lost,
          bx: close_bx_i,
          suspect: table_q.suspect || (|counts_i.bad)
      };

  sl_secded_enc #(
      .DATA_W(RowDataW)
  ) u_enc (
      .data_i(wrow),
      .code_o(wcode)
  );

  sl_px_table_ram #(
      .WIDTH(RowCodeW)
  ) u_ram (
      .clk_i    (clk_i),
      .ce_i     (write || read),
      .we_i     (write),
      .addr_i   (write ? close.row : row_req_i.row),
      .wdata_i  (wcode),
      .rd_bank_i(table_q.read_bank),
      .rdata_o  (rcode)
  );

  // READ RESPONSE
  // The row is registered encoded and corrected on the way out.
  always_ff @(posedge clk_i) begin
    if (table_q.read) begin
      rsp_code_q <= rcode;
    end
  end

  sl_secded_dec #(
      .DATA_W(RowDataW)
  ) u_dec (
      .code_i  (rsp_code_q),
      .data_o  (rsp_row),
      .single_o(rsp_single),
      .double_o(rsp_double)
  );

  always_comb begin
    row_rsp_o = '0;
    row_rsp_o.valid = table_q.rsp;
    row_rsp_o.row = rsp_row;
    row_rsp_o.written = table_q.rsp && table_q.rsp_written;
    row_rsp_o.double_err = table_q.rsp && rsp_double;
  end

  // RELEASE MASK
  sl_release_mask u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .counting_o(counting),
      .mismatch_o(release_mismatch)
  );

  // EVENTS
  // Rows not written since the start may hold anything, so their errors are
  // not counted.
  always_comb begin
    evt_d = '0;
    evt_d[EvBufSingle] = table_q.rsp && table_q.rsp_written && rsp_single;
    evt_d[EvBufDouble] = table_q.rsp && table_q.rsp_written && rsp_double;
    evt_d[EvTmrTable] = counting && (table_mismatch || release_mismatch);
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;
  assign lost_count_o = table_q.lost_count;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (TableReadLatency == 2 && Groups == NumGroups && TsW == 9 && CycCloseValid < CycTableWrite)
    else $error("sl_px_bx_table: 512 rows, two-stage reads, advance before the write");
  end

  a_evt_own_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) (evt_o & ~OwnEvents) == '0);
  a_read_schedule :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    row_req_i.valid |-> running && cyc <= CycLastRead);
  a_read_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    read |-> ##TableReadLatency row_rsp_o.valid);
  a_rsp_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    row_rsp_o.valid && row_rsp_o.written |-> !$isunknown(
      row_rsp_o
  ));
  a_close_row :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    running && close.valid |-> close.row == tick_i[0].seq - TsW'(rcfg_i[0].drain) - 1'b1);
  a_suspect_until_resync :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    table_q.suspect && !cmd_i[0].resync |=> table_q.suspect);
  for (genvar g = 0; g < NumGroups; g++) begin : g_assert
    a_lost_count_zero :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      running && close.valid && cyc >= CycCloseValid && cyc <= CycTableWrite && counts_i.bad[g]
      |-> counts_i.count[g] == '0 && counts_i.lost[g]);
    a_closing_forward :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      !cmd_i[0].resync |=> table_q.closing[g] - $past(
        table_q.closing[g]
    ) <= PtrW'(CFG.mem_words));
  end
`endif

endmodule
