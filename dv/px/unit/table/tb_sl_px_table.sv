// Self-checking testbench of the BX table against a model of the closing pointers and rows.
`timescale 1ns / 1ps
module tb_sl_px_table;
  import sl_px_pkg::*;

  localparam int unsigned Groups = NumGroups;
  localparam int unsigned Rows = 2 ** TsW;
  localparam int unsigned PtrMask = 2 ** PtrW - 1;
  localparam int unsigned RowCodeW = RowDataW + sl_prim_pkg::sl_ecc_bits(RowDataW);
  localparam int unsigned TableStateW = NumGroups * PtrW + 7;  // bits of the triplicated state
  localparam longint Watchdog = 200000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic [2:0] rst_n = '1;  // falls at time 0.5 so that the DUT sees a reset edge
  logic rst_vote_n;
  longint now = 0;

  always #1 clk = ~clk;

  assign rst_vote_n = (rst_n[0] & rst_n[1]) | (rst_n[1] & rst_n[2]) | (rst_n[0] & rst_n[2]);

  // TIMING MODEL
  // As in the timing unit: cycle 0 of the first slot is not yet running, and
  // RESYNC restarts since(c) and applies the configuration at the boundary.
  logic run_r = 1'b0;
  logic slot_on = 1'b0;
  logic [CycleW-1:0] cyc_r = '0;
  logic [TsW-1:0] seq_r = '0;
  logic [SinceW-1:0] since_r = '0;
  logic resync_r = 1'b0;
  logic resync_plan = 1'b0;
  sl_px_rcfg_t rcfg_r = RcfgReset;
  sl_px_rcfg_t rcfg_next = RcfgReset;
  int pre_slot = 0;

  // DUT
  sl_px_tick_t [2:0] tick;
  sl_px_rcfg_t [2:0] rcfg;
  sl_px_cmd_t [2:0] cmd;
  sl_px_close_t [2:0] close;
  sl_px_close_t close_tb;
  logic [BxW-1:0] close_bx = '0;
  sl_px_counts_t counts = '0;
  sl_px_row_req_t row_req = '0;
  sl_px_row_rsp_t row_rsp;
  sl_px_evt_t evt;
  logic lost_count;

  assign close_tb = '{
          valid: since_r > SinceW'(rcfg_r.drain),
          row: seq_r - TsW'(rcfg_r.drain) - 1'b1
      };

  for (genvar k = 0; k < 3; k++) begin : g_copy
    assign tick[k]  = '{running: run_r, cyc: cyc_r, seq: seq_r, since: since_r};
    assign rcfg[k]  = rcfg_r;
    assign cmd[k]   = '{resync: resync_r, counter_reset: 1'b0};
    assign close[k] = close_tb;
  end

  sl_px_bx_table #(
      .CFG(SL_PX_CFG)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rst_vote_ni (rst_vote_n),
      .tick_i      (tick),
      .rcfg_i      (rcfg),
      .cmd_i       (cmd),
      .close_i     (close),
      .close_bx_i  (close_bx),
      .counts_i    (counts),
      .row_req_i   (row_req),
      .row_rsp_o   (row_rsp),
      .lost_count_o(lost_count),
      .evt_o       (evt)
  );

  // HELPERS
  int errors = 0;

  function automatic void fail(input string msg);
    $display("%0t tb_sl_px_table: FAIL %s", $time, msg);
    errors++;
  endfunction

  function automatic int rnd(input int n);
    return (n <= 0) ? 0 : int'($urandom % n);
  endfunction

  // MODEL
  typedef struct {
    logic valid;
    logic [TsW-1:0] row;
    logic written;
    sl_px_row_t data;
    int flips;  // bits flipped in the stored row since it was written
  } expect_t;

  int closing_m[Groups];
  sl_px_row_t rows_m[Rows];
  bit written_m[Rows];  // written since the start
  int flips_m[Rows];
  expect_t rsp_pipe[2];
  sl_px_counts_t counts_now;
  logic [BxW-1:0] bx_now;

  longint n_reads = 0;
  longint n_written_reads = 0;
  longint n_rows = 0;
  longint n_resync = 0;
  longint n_resets = 0;
  longint n_single = 0;
  longint n_double = 0;
  longint n_tmr = 0;
  longint exp_single = 0;
  longint exp_double = 0;
  bit upsets_seen = 1'b0;
  bit suspect_m = 1'b0;  // a count was lost since the start
  bit lost_count_m = 1'b0;  // lost_count_o due in this cycle
  longint n_lost_counts = 0;
  longint n_suspect_reads = 0;

  function automatic void model_clear();
    suspect_m = 1'b0;
    for (int g = 0; g < Groups; g++) closing_m[g] = 0;
    for (int r = 0; r < Rows; r++) begin
      written_m[r] = 1'b0;
      flips_m[r]   = 0;
    end
  endfunction

  // STIMULUS KNOBS
  int p_read = 60;
  int count_max = 12;
  bit resync_want = 1'b0;
  sl_px_rcfg_t resync_cfg = RcfgReset;
  bit reset_want = 1'b0;
  int reset_left = 0;
  int p_lost = 0;  // per mille of closings with a count lost to a double error
  int flip_row = -1;  // row to take an upset, -1 none
  int flip_bits = 1;

  // CYCLE PROCESS
  always @(posedge clk) begin
    logic boundary;
    logic [TsW-1:0] age;
    expect_t req_exp;
    now++;

    req_exp = '{valid: 1'b0, row: '0, written: 1'b0, data: '0, flips: 0};

    if (rst_n == 3'b111 && slot_on) begin
      // response of the read two cycles ago
      if (row_rsp.valid != rsp_pipe[1].valid) begin
        fail("response valid outside the read latency");
      end else if (rsp_pipe[1].valid) begin
        n_reads++;
        if (row_rsp.written != rsp_pipe[1].written) begin
          fail($sformatf(
               "row %0d written %0d, expected %0d",
               rsp_pipe[1].row,
               row_rsp.written,
               rsp_pipe[1].written
               ));
        end else if (rsp_pipe[1].written) begin
          n_written_reads++;
          if (rsp_pipe[1].flips <= 1 && (row_rsp.double_err || row_rsp.row != rsp_pipe[1].data)) begin
            fail($sformatf(
                 "row %0d read %h, expected %h", rsp_pipe[1].row, row_rsp.row, rsp_pipe[1].data));
          end
          if (rsp_pipe[1].data.suspect) n_suspect_reads++;
          if (rsp_pipe[1].flips == 1) exp_single++;
          if (rsp_pipe[1].flips == 2) begin
            exp_double++;
            if (!row_rsp.double_err)
              fail($sformatf("double error in row %0d missed", rsp_pipe[1].row));
          end
        end
      end

      // events, one cycle after the response
      if (evt[EvBufSingle]) n_single++;
      if (evt[EvBufDouble]) n_double++;
      if (evt[EvTmrTable]) begin
        n_tmr++;
        if (!upsets_seen) fail("mismatch counted without an upset");
      end

      // lost counts: seen in cycles 4 to 6, reported one cycle later
      if (lost_count !== lost_count_m) begin
        fail($sformatf("lost count %b, expected %b", lost_count, lost_count_m));
      end
      lost_count_m = run_r && close_tb.valid && cyc_r >= CycCloseValid &&
          cyc_r <= CycTableWrite && counts.bad != '0;
      if (lost_count_m) suspect_m = 1'b1;

      // closing: pointers advance with the counts of cycle 4, the row is
      // written in cycle 6 with the label held from cycle 2
      if (run_r && close_tb.valid && cyc_r == CycCloseValid) begin
        for (int g = 0; g < Groups; g++) begin
          closing_m[g] = (closing_m[g] + int'(counts.count[g])) & PtrMask;
        end
      end
      if (run_r && close_tb.valid && cyc_r == CycTableWrite) begin
        for (int g = 0; g < Groups; g++) begin
          rows_m[close_tb.row].ends[g] = PtrW'(closing_m[g]);
          rows_m[close_tb.row].lost[g] = counts.lost[g];
        end
        rows_m[close_tb.row].bx = close_bx;
        rows_m[close_tb.row].suspect = suspect_m;
        written_m[close_tb.row] = 1'b1;
        flips_m[close_tb.row] = 0;
        n_rows++;
      end

      // RESYNC in cycle 0 of the start crossing, before this cycle's read
      if (resync_r) begin
        model_clear();
        n_resync++;
      end

      // read asked in this cycle
      if (row_req.valid) begin
        req_exp.valid = 1'b1;
        req_exp.row = row_req.row;
        req_exp.written = written_m[row_req.row];
        req_exp.data = rows_m[row_req.row];
        req_exp.flips = flips_m[row_req.row];
        // the start rule must agree with the rows actually written
        age = seq_r - row_req.row;
        if (written_m[row_req.row] != (SinceW'(age) <= since_r)) begin
          fail($sformatf(
               "row %0d written %0d against the start rule", row_req.row, written_m[row_req.row]));
        end
      end

    end
    rsp_pipe[1] = rsp_pipe[0];
    rsp_pipe[0] = req_exp;

    // RESET SEQUENCE
    if (reset_want && rst_n == 3'b111) begin
      reset_want = 1'b0;
      rst_n <= '0;
      reset_left = 2 + rnd(4);
      slot_on <= 1'b0;
      run_r <= 1'b0;
      cyc_r <= '0;
      seq_r <= '0;
      since_r <= '0;
      resync_r <= 1'b0;
      resync_plan <= 1'b0;
      rcfg_r <= RcfgReset;
      row_req <= '0;
      model_clear();
      lost_count_m = 1'b0;
      rsp_pipe[0].valid = 1'b0;
      rsp_pipe[1].valid = 1'b0;
      n_resets++;
    end else if (rst_n != 3'b111) begin
      if (reset_left > 0) begin
        reset_left--;
      end else if (rst_n == 3'b000) begin
        rst_n[rnd(3)] <= 1'b1;
        reset_left = rnd(2);
      end else begin
        rst_n <= 3'b111;
        pre_slot = 4 + rnd(12);
      end
    end else if (!slot_on) begin
      if (pre_slot > 0) begin
        pre_slot--;
      end else begin
        slot_on <= 1'b1;
        cyc_r   <= '0;
        seq_r   <= '0;
        since_r <= '0;
      end
    end else begin
      // SLOT ADVANCE
      logic [CycleW-1:0] cyc_n;
      boundary = cyc_r == CycleW'(SL_PX_CFG.slot_cycles - 1);
      cyc_n = cyc_r + 1'b1;
      run_r <= 1'b1;
      cyc_r <= cyc_n;
      resync_r <= 1'b0;
      if (boundary) begin
        seq_r <= seq_r + 1'b1;
        if (resync_plan) begin
          since_r <= '0;
          rcfg_r <= rcfg_next;
          resync_r <= 1'b1;
          resync_plan <= 1'b0;
        end else if (since_r != '1) begin
          since_r <= since_r + 1'b1;
        end
        if (resync_want && !resync_plan) begin
          resync_want = 1'b0;
          resync_plan <= 1'b1;
          rcfg_next   <= resync_cfg;
        end
      end

      // counts valid from cycle 4, label from cycle 2, noise before
      if (cyc_n == CycCloseValid) begin
        for (int g = 0; g < Groups; g++) begin
          counts_now.count[g] = CountW'(rnd(100) < 5 ? rnd(513) : rnd(count_max + 1));
          counts_now.lost[g]  = rnd(8) == 0;
        end
        // A lane gives a count lost to a double error as zero and lost.
        counts_now.bad = '0;
        if (rnd(1000) < p_lost) begin
          int g;
          g = rnd(Groups);
          counts_now.bad[g] = 1'b1;
          counts_now.count[g] = '0;
          counts_now.lost[g] = 1'b1;
          n_lost_counts++;
        end
        counts <= counts_now;
      end else if (cyc_n < CycCloseValid) begin
        counts <= sl_px_counts_t'({$urandom, $urandom, $urandom});
      end
      if (cyc_n == CycleW'(2)) begin
        bx_now = BxW'(rnd(4095));
        close_bx <= bx_now;
      end else if (cyc_n < CycleW'(2)) begin
        close_bx <= BxW'($urandom);
      end

      // reads in cycles 0 to 5 of rows the trigger unit may ask for, at
      // least D + 2 crossings old
      row_req <= '0;
      if (run_r && cyc_n <= CycTableWrite - 1'b1 && rnd(100) < p_read) begin
        logic [TsW-1:0] seq_n;
        int age;
        seq_n = boundary ? seq_r + 1'b1 : seq_r;
        age   = int'(rcfg_r.drain) + 2 + rnd(Rows - int'(rcfg_r.drain) - 2);
        if (rnd(3) == 0) age = int'(rcfg_r.drain) + 2 + rnd(8);
        row_req <= '{valid: 1'b1, row: seq_n - TsW'(age)};
      end
    end

    if (now > Watchdog) begin
      fail("watchdog");
      $display("tb_sl_px_table: FAIL");
      $finish;
    end
  end

  // UPSETS
  // A flipped bit in a stored row must be corrected, two must be flagged,
  // and a flipped copy of the closing state must change nothing.
  task automatic flip_stored(input int row, input int bits);
    int b0;
    int b1;
    b0 = rnd(RowCodeW);
    b1 = (b0 + 1 + rnd(RowCodeW - 1)) % RowCodeW;
    if (row < Rows / 2) begin
      u_dut.u_ram.g_bank[0].u_macro.mem[row][b0] = ~u_dut.u_ram.g_bank[0].u_macro.mem[row][b0];
      if (bits == 2) begin
        u_dut.u_ram.g_bank[0].u_macro.mem[row][b1] = ~u_dut.u_ram.g_bank[0].u_macro.mem[row][b1];
      end
    end else begin
      u_dut.u_ram.g_bank[1].u_macro.mem[row-Rows/2][b0] =
          ~u_dut.u_ram.g_bank[1].u_macro.mem[row-Rows/2][b0];
      if (bits == 2) begin
        u_dut.u_ram.g_bank[1].u_macro.mem[row-Rows/2][b1] =
            ~u_dut.u_ram.g_bank[1].u_macro.mem[row-Rows/2][b1];
      end
    end
    flips_m[row] += bits;
  endtask

  task automatic flip_copy(input int copy, input int bit_index);
    case (copy)
      0: u_dut.u_table.g_copy[0].copy_q[bit_index] = ~u_dut.u_table.g_copy[0].copy_q[bit_index];
      1: u_dut.u_table.g_copy[1].copy_q[bit_index] = ~u_dut.u_table.g_copy[1].copy_q[bit_index];
      default:
      u_dut.u_table.g_copy[2].copy_q[bit_index] = ~u_dut.u_table.g_copy[2].copy_q[bit_index];
    endcase
  endtask

  // SCENARIO
  task automatic crossings(input int n);
    repeat (n * SL_PX_CFG.slot_cycles) @(posedge clk);
  endtask

  task automatic wait_running();
    do @(posedge clk); while (!(slot_on && run_r));
  endtask

  task automatic do_resync(input sl_px_rcfg_t cfg);
    resync_cfg  = cfg;
    resync_want = 1'b1;
    do @(posedge clk); while (resync_want || !resync_r);
  endtask

  task automatic do_reset();
    reset_want = 1'b1;
    do @(posedge clk); while (reset_want);
    wait_running();
  endtask

  function automatic sl_px_rcfg_t random_cfg();
    sl_px_rcfg_t cfg;
    cfg = RcfgReset;
    cfg.drain = DrainW'(rnd(DrainMax + 1));
    return cfg;
  endfunction

  // Upsets in rows that are written and stay readable for a while: a row
  // D + 10 crossings old is rewritten only 500 crossings later.
  task automatic upset_rows(input int n, input int bits);
    for (int i = 0; i < n; i++) begin
      int row;
      @(negedge clk);
      row = int'(seq_r - TsW'(int'(rcfg_r.drain) + 10 + rnd(200)));
      if (written_m[row] && flips_m[row] == 0) begin
        flip_stored(row, bits);
        upsets_seen = 1'b1;
      end
      crossings(2);
    end
  endtask

  // The stimulus has its own seed, so that it does not depend on how many
  // flops the simulator fills with random values at time 0.
  localparam int unsigned Seed = 7;

  initial begin
    void'($urandom(Seed));
    model_clear();
    rsp_pipe[0] = '{valid: 1'b0, row: '0, written: 1'b0, data: '0, flips: 0};
    rsp_pipe[1] = rsp_pipe[0];

    // power-up, with rows of random content
    for (int r = 0; r < Rows / 2; r++) begin
      u_dut.u_ram.g_bank[0].u_macro.mem[r] = {$urandom, $urandom, $urandom, $urandom};
      u_dut.u_ram.g_bank[1].u_macro.mem[r] = {$urandom, $urandom, $urandom, $urandom};
    end
    #0.5 rst_n = '0;
    reset_left = 3;
    wait_running();

    // a full lap of rows and more, reads of written and unwritten rows
    crossings(700);

    // RESYNC with other drain limits, pointers restart, rows kept
    for (int i = 0; i < 4; i++) begin
      do_resync(random_cfg());
      crossings(50 + rnd(300));
    end

    // large counts, pointers wrapping
    count_max = 400;
    crossings(200);
    count_max = 12;

    // single and double flips in stored rows
    upset_rows(40, 1);
    upset_rows(10, 2);
    crossings(600);

    // counts lost to double errors mark every later row until RESYNC
    p_lost = 30;
    crossings(150);
    p_lost = 0;
    crossings(100);
    do_resync(random_cfg());
    crossings(600);

    // flipped copies of the closing state
    for (int i = 0; i < 60; i++) begin
      @(negedge clk);
      upsets_seen = 1'b1;
      flip_copy(rnd(3), rnd(TableStateW));
      crossings(1);
    end

    // resets in the middle of traffic
    for (int i = 0; i < 3; i++) begin
      crossings(20 + rnd(100));
      do_reset();
    end
    crossings(300);

    if (n_single != exp_single || n_double != exp_double) begin
      fail($sformatf(
           "corrections %0d and double errors %0d counted, expected %0d and %0d",
           n_single,
           n_double,
           exp_single,
           exp_double
           ));
    end
    if (n_written_reads < 1000 || n_reads - n_written_reads < 100 || exp_single == 0 ||
        exp_double == 0 || n_tmr == 0 || n_resync < 5 || n_resets < 3 || n_lost_counts == 0 ||
        n_suspect_reads < 100) begin
      fail("stimulus did not reach every case");
    end

    $display("tb_sl_px_table: %0d rows written, %0d reads (%0d of written rows), %0d RESYNC",
             n_rows, n_reads, n_written_reads, n_resync);
    $display("tb_sl_px_table: %0d corrected, %0d double errors, %0d mismatch events", n_single,
             n_double, n_tmr);
    $display("tb_sl_px_table: %0d lost counts, %0d reads of rows marked by them", n_lost_counts,
             n_suspect_reads);
    if (errors == 0) begin
      $display("tb_sl_px_table: PASS");
    end else begin
      $display("tb_sl_px_table: FAIL (%0d errors)", errors);
    end
    $finish;
  end

endmodule
