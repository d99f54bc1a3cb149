// Self-checking test of the SEC-DED codec, the voter, the triplicated register and the resets.
`timescale 1ns / 1ps
module tb_sl_prim;

  localparam int unsigned Widths[4] = '{14, 37, 64, 197};

  int errors = 0;

  // SEC-DED
  for (genvar w = 0; w < 4; w++) begin : g_codec
    localparam int unsigned DataW = Widths[w];
    localparam int unsigned CodeW = DataW + sl_pkg::sl_ecc_bits(DataW);

    logic [DataW-1:0] data;
    logic [CodeW-1:0] code;
    logic [CodeW-1:0] flipped;
    logic [DataW-1:0] data_out;
    logic single, double;

    sl_secded_enc #(.DATA_W(DataW)) u_enc (
        .data_i(data),
        .code_o(code)
    );
    sl_secded_dec #(.DATA_W(DataW)) u_dec (
        .code_i  (flipped),
        .data_o  (data_out),
        .single_o(single),
        .double_o(double)
    );

    initial begin
      int bit_a, bit_b;
      for (int trial = 0; trial < 3000; trial++) begin
        for (int b = 0; b < DataW; b++) data[b] = 1'($urandom());
        #1;
        flipped = code;
        #1;
        if (data_out !== data || single || double) begin
          $display("FAIL clean w=%0d", DataW);
          errors++;
        end
        bit_a = $urandom_range(CodeW - 1);
        flipped[bit_a] = ~flipped[bit_a];
        #1;
        if (data_out !== data || !single || double) begin
          $display("FAIL single w=%0d bit %0d", DataW, bit_a);
          errors++;
        end
        do bit_b = $urandom_range(CodeW - 1); while (bit_b == bit_a);
        flipped[bit_b] = ~flipped[bit_b];
        #1;
        if (!double || single) begin
          $display("FAIL double w=%0d bits %0d %0d", DataW, bit_a, bit_b);
          errors++;
        end
      end
    end
  end

  // TRIPLICATED REGISTER
  logic clk = 0;
  logic [2:0] rst_n = '0;
  logic [7:0] next;
  logic [2:0][7:0] d;
  logic [7:0] q;
  logic [2:0][7:0] copies;
  logic mismatch;

  always #1 clk = ~clk;

  sl_tmr_reg #(
      .WIDTH(8),
      .RESET_VALUE(8'h5A)
  ) u_tmr (
      .clk_i(clk),
      .rst_ni(rst_n),
      .d_i(d),
      .q_o(q),
      .copies_o(copies),
      .mismatch_o(mismatch)
  );

  logic [7:0] upset = '0;

  assign next = q + 8'd1;
  assign d = {next, next ^ upset, next};

  // PROOF HARNESS UNDER RANDOM UPSETS
  logic [3:0] fv_next;
  logic [1:0] fv_victim;
  logic [3:0] fv_flip;
  logic fv_flipped_q = 1'b0;

  sl_tmr_reg_fv #(
      .WIDTH(4)
  ) u_fv (
      .clk_i(clk),
      .rst_ni(rst_n[0]),
      .next_i(fv_next),
      .victim_i(fv_victim),
      .flip_i(fv_flip)
  );

  always @(negedge clk) begin
    fv_next = 4'($urandom());
    fv_victim = 2'($urandom_range(2));
    fv_flip = (!fv_flipped_q && $urandom_range(3) == 0) ? 4'($urandom()) : 4'd0;
  end

  always @(posedge clk) fv_flipped_q <= (fv_flip != 0);

  // STROBE PROOF HARNESS UNDER RANDOM TICK UPSETS
  logic marker = 1'b0;
  logic [1:0] st_victim;
  sl_pkg::sl_tick_t st_flip;
  logic st_flipped_q = 1'b0;
  logic [1:0] st_strobe_victim;
  int marker_count = 0;
  int strobe_flips = 0;

  sl_strobe_fv u_strobe_fv (
      .clk_i(clk),
      .rst_ni(rst_n[0]),
      .bx_marker_i(marker),
      .cmd_i(sl_pkg::CmdNone),
      .orbit_len_i(12'd64),
      .align_i(4'd4),
      .victim_i(st_victim),
      .flip_i(st_flip),
      .strobe_victim_i(st_strobe_victim),
      .out_seq_i('0),
      .out_xrec_i('0),
      .out_warm_i('0),
      .entry_i('0),
      .single_i(1'b0),
      .double_i(1'b0)
  );

  always @(negedge clk) begin
    marker_count = (marker_count + 1) % 11;
    marker = marker_count == 0;
    st_victim = 2'($urandom_range(2));
    st_flip = (!st_flipped_q && $urandom_range(3) == 0) ? sl_pkg::sl_tick_t'($urandom()) : '0;
    st_strobe_victim = 2'($urandom_range(3));
    if (st_strobe_victim != 2'd3 && u_strobe_fv.strobe_copies[st_strobe_victim]) strobe_flips++;
  end

  always @(posedge clk) st_flipped_q <= (st_flip != '0);

  // RESET SYNCHRONIZERS UNDER FLIPS
  // Each synchronizer flop is flipped once in every cycle from two cycles
  // before the release of rst_ni to eight edges after it. The majority must
  // rise two edges after the release and never pulse, while a flip from the
  // second edge on must pulse its own synchronizer (6 flops x 7 cycles).
  localparam int unsigned FlipFirst = 2;
  localparam int unsigned FlipLast = 8;
  localparam int unsigned WatchCycles = 12;

  logic rg_rst_n = 1'b0;
  logic [2:0] rg_sync_n;
  logic rg_vote_n;
  logic rg_start = 1'b0;
  logic rg_done = 1'b0;
  int rg_checks = 0;
  int rg_pulses = 0;

  sl_rst_gen u_rst_gen (
      .clk_i      (clk),
      .rst_ni     (rg_rst_n),
      .rst_no     (rg_sync_n),
      .rst_vote_no(rg_vote_n)
  );

  task automatic flip_sync(input int copy, input int stage);
    case (copy)
      0: u_rst_gen.g_sync[0].u_sync.sync_q[stage] = ~u_rst_gen.g_sync[0].u_sync.sync_q[stage];
      1: u_rst_gen.g_sync[1].u_sync.sync_q[stage] = ~u_rst_gen.g_sync[1].u_sync.sync_q[stage];
      default: u_rst_gen.g_sync[2].u_sync.sync_q[stage] = ~u_rst_gen.g_sync[2].u_sync.sync_q[stage];
    endcase
  endtask

  initial begin
    wait (rg_start);
    @(negedge clk);
    for (int copy = 0; copy < 3; copy++) begin
      for (int stage = 0; stage < 2; stage++) begin
        for (int offset = 0; offset <= FlipFirst + FlipLast; offset++) begin
          bit pulsed;
          rg_rst_n = 1'b0;
          repeat (3) @(negedge clk);
          for (int ahead = FlipFirst; ahead > 0; ahead--) begin
            if (offset == FlipFirst - ahead) flip_sync(copy, stage);
            @(negedge clk);
          end
          rg_rst_n = 1'b1;
          pulsed = 1'b0;
          for (int edges = 0; edges < WatchCycles; edges++) begin
            if (offset == FlipFirst + edges) flip_sync(copy, stage);
            #0.1;
            rg_checks++;
            if (rg_vote_n !== (edges >= 2)) begin
              $display("FAIL reset vote %b after %0d edges, flip of copy %0d stage %0d at offset %0d",
                       rg_vote_n, edges, copy, stage, offset);
              errors++;
            end
            if (edges >= 2 && !rg_sync_n[copy]) pulsed = 1'b1;
            @(negedge clk);
          end
          rg_pulses += int'(pulsed);
        end
      end
    end
    rg_done = 1'b1;
  end

  initial begin
    logic [7:0] expected;
    #20;
    if (q !== 8'h5A) begin
      $display("FAIL tmr reset value %h", q);
      errors++;
    end
    rst_n = '1;
    repeat (5) @(posedge clk);
    #0.1;
    expected = q;
    upset = 8'hFF;
    @(posedge clk);
    #0.1;
    upset = 8'h00;
    expected = expected + 8'd1;
    if (q !== expected || !mismatch) begin
      $display("FAIL tmr vote under a flip %h %h %b %h", q, expected, mismatch, copies);
      errors++;
    end
    @(posedge clk);
    #0.1;
    if (mismatch || q !== expected + 8'd1) begin
      $display("FAIL tmr not repaired after one cycle");
      errors++;
    end
    #4000;
    if (!u_strobe_fv.seen_q) begin
      $display("FAIL strobe harness never saw a strobe");
      errors++;
    end
    // The release check of sl_rst_gen assumes no upset, and Verilator turns
    // off every assertion at once, so the flips run after the other parts.
    $assertoff;
    rg_start = 1'b1;
    wait (rg_done);
    if (strobe_flips < 20) begin
      $display("FAIL only %0d strobe copies flipped while high", strobe_flips);
      errors++;
    end
    if (rg_pulses < 42) begin
      $display("FAIL only %0d synchronizer pulses seen", rg_pulses);
      errors++;
    end
    $display("tb_sl_prim: %0d reset-vote checks, %0d synchronizer pulses, %0d strobe copies flipped high",
             rg_checks, rg_pulses, strobe_flips);
    if (errors == 0) $display("tb_sl_prim: PASS");
    else $display("tb_sl_prim: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
