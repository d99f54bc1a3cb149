// One input lane: voted capture, word alignment, buffer and checked read.
module sl_align_lane
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned RotW = $clog2(LinkW),
    localparam int unsigned DelayW = $clog2(CFG.hist_depth),
    localparam int unsigned EntryW = 1 + StampW + LinkW,
    localparam int unsigned CodeW = EntryW + sl_ecc_bits(EntryW)
) (
    input logic clk_i,
    // The resets are also the disable condition of the assertions.
    /* verilator lint_off SYNCASYNCNET */
    input logic [2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [LinkW-1:0] data_i,
    input logic valid_i,
    input logic run_i,
    input logic [CycleW-1:0] cycle_i,
    input logic [SeqW-1:0] seq_i,
    input logic [SeqW-1:0] rd_seq_i,
    input logic [StampW-1:0] rd_stamp_i,  // stamp of the crossing checked now
    input logic [CycleW-1:0] capture_cycle_i,
    input logic [CycleW-1:0] eval_cycle_i,
    input logic [CFG.hist_depth-1:0] sync_hist_i,
    input logic [AlignW-1:0] align_i,
    input logic link_reset_i,
    input logic enable_i,
    input logic realign_i,
    output logic [LinkW-1:0] word_o,
    output logic down_o,
    output logic err_o,
    output logic corrected_o,
    output sl_lane_status_t status_o,
    output logic lock_loss_o,
    output logic mismatch_o
);

  localparam int unsigned SampleCount = 3;
  localparam int unsigned StrobeLag = SampleCount + 1;  // strobe to capture
  localparam int unsigned ReadLag = 2;  // buffer read to check

  typedef struct packed {
    logic valid;
    logic [StampW-1:0] stamp;
    logic [LinkW-1:0] word;
  } entry_t;

  logic [SampleCount-1:0][LinkW-1:0] sample_q;
  logic [StrobeLag-1:0] strobe_q;
  logic [LinkW-1:0] vote;
  logic [LinkW-1:0] word_q;
  logic [2*LinkW-1:0] window;
  logic hit;
  logic [RotW-1:0] hit_rotation;
  logic [RotW-1:0] rotation;
  logic [LinkW-1:0] rotated;
  logic capture;
  logic capture_q;
  logic hit_q;
  logic [RotW-1:0] hit_rotation_q;
  logic [LinkW-1:0] rotated_q;

  logic write;
  logic [DelayW-1:0] delay;
  logic [SeqW-1:0] wr_sender;
  entry_t wr_entry;
  logic [CodeW-1:0] wr_code;
  logic [CodeW-1:0] rd_code;
  entry_t rd_entry;
  logic rd_single;
  logic rd_double;
  entry_t entry_q;
  logic single_q;
  logic double_q;
  logic usable;
  logic [ReadLag-1:0] usable_q;
  logic [ReadLag-1:0] enabled_q;
  logic entry_good;

  // SAMPLES
  always_ff @(posedge clk_i) begin
    sample_q[0] <= data_i;
    sample_q[SampleCount-1:1] <= sample_q[SampleCount-2:0];
    strobe_q <= {strobe_q[StrobeLag-2:0], valid_i};
  end

  // VOTE AND SEARCH
  assign vote = (sample_q[0] & sample_q[1]) | (sample_q[1] & sample_q[2]) | (sample_q[0] & sample_q[2]);
  assign window = {vote, word_q};

  sl_sync_search u_search (
      .window_i  (window[2*LinkW-2:0]),
      .hit_o     (hit),
      .rotation_o(hit_rotation)
  );

  // ROTATE
  assign rotated = window[{1'b0, rotation}+:LinkW];

  always_ff @(posedge clk_i) begin
    if (capture) begin
      word_q <= vote;
    end
    capture_q      <= capture;
    hit_q          <= hit;
    hit_rotation_q <= hit_rotation;
    rotated_q      <= rotated;
  end

  // LOCK
  sl_align_lock #(
      .CFG(CFG)
  ) u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .run_i          (run_i),
      .cycle_i        (cycle_i),
      .seq_i          (seq_i),
      .rd_seq_i       (rd_seq_i),
      .capture_cycle_i(capture_cycle_i),
      .eval_cycle_i   (eval_cycle_i),
      .sync_hist_i    (sync_hist_i),
      .align_i        (align_i),
      .link_reset_i   (link_reset_i),
      .enable_i       (enable_i),
      .realign_i      (realign_i),
      .valid_i        (valid_i),
      .strobe_i       (strobe_q[StrobeLag-1]),
      .eval_i         (capture_q),
      .hit_i          (hit_q),
      .hit_rotation_i (hit_rotation_q),
      .sync_ok_i      (rotated_q == SyncWord),
      .capture_o      (capture),
      .write_o        (write),
      .rotation_o     (rotation),
      .delay_o        (delay),
      .usable_o       (usable),
      .status_o       (status_o),
      .lock_loss_o    (lock_loss_o),
      .mismatch_o     (mismatch_o)
  );

  // ENCODE AND WRITE
  assign wr_sender = seq_i - SeqW'(delay);
  assign wr_entry  = '{valid: 1'b1, stamp: wr_sender[HistAw+:StampW], word: rotated_q};

  sl_secded_enc #(
      .DATA_W(EntryW)
  ) u_enc (
      .data_i(wr_entry),
      .code_o(wr_code)
  );

  sl_ram_flop #(
      .WORDS   (CFG.hist_depth),
      .WIDTH   (CodeW),
      .NUM_READ(1)
  ) u_buf (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(wr_sender[HistAw-1:0]),
      .wdata_i(wr_code),
      .raddr_i(rd_seq_i[HistAw-1:0]),
      .rdata_o(rd_code)
  );

  // DECODE
  sl_secded_dec #(
      .DATA_W(EntryW)
  ) u_dec (
      .code_i  (rd_code),
      .data_o  (rd_entry),
      .single_o(rd_single),
      .double_o(rd_double)
  );

  always_ff @(posedge clk_i) begin
    entry_q   <= rd_entry;
    single_q  <= rd_single;
    double_q  <= rd_double;
    usable_q  <= {usable_q[ReadLag-2:0], usable};
    enabled_q <= {enabled_q[ReadLag-2:0], enable_i};
  end

  // CHECK AND ZERO
  assign entry_good = entry_q.valid && entry_q.stamp == rd_stamp_i && !double_q;
  assign word_o = usable_q[ReadLag-1] && entry_good ? entry_q.word : '0;
  assign down_o = enabled_q[ReadLag-1] && !usable_q[ReadLag-1];
  assign err_o = usable_q[ReadLag-1] && !entry_good;
  assign corrected_o = usable_q[ReadLag-1] && single_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) write |-> !$isunknown(wr_code));
  a_flags_zero :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    down_o || err_o |-> word_o == '0);
  a_disabled_silent :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    !enabled_q[ReadLag-1] |-> word_o == '0 && !down_o && !err_o && !corrected_o);
  a_down_err_apart :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !(down_o && err_o));
`endif

endmodule
