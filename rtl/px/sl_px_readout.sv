// Readout: event words from the queue head and the hit memory, output FIFO and links.
module sl_px_readout
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type event_t = sl_px_event_t,
    parameter type mem_rd_req_t = sl_px_mem_rd_req_t,
    parameter type mem_rd_rsp_t = sl_px_mem_rd_rsp_t,
    localparam int unsigned RetireW = 2
) (
    input  logic                                             clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic        [                  2:0]              rst_ni,
    input  logic                                             rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sl_px_tick_t [                  2:0]              tick_i,
    input  sl_px_rcfg_t [                  2:0]              rcfg_i,
    input  sl_px_cmd_t  [                  2:0]              cmd_i,
    input  event_t                                           head_i,
    input  logic        [                  2:0]              head_valid_i,
    output logic        [                  2:0]              pop_o,
    output logic        [                  2:0][RetireW-1:0] retire_o,
    output mem_rd_req_t                                      mem_rd_req_o,
    // Single errors are counted by the hit memory.
    /* verilator lint_off UNUSEDSIGNAL */
    input  mem_rd_rsp_t                                      mem_rd_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [CFG.num_out_links-1:0][  WordW-1:0] out_data_o,
    output logic                                             out_strobe_o,
    output sl_px_evt_t                                       evt_o
);

  localparam int unsigned FillW = $clog2(CFG.out_fifo_depth + 1);
  localparam int unsigned DataW = WordW + 1;
  localparam int unsigned Latency = MemReadLatency;
  localparam sl_px_evt_t OwnEvents = (sl_px_evt_t'(1) << EvEvent) |
      (sl_px_evt_t'(1) << EvBufSingle) | (sl_px_evt_t'(1) << EvBufDouble) |
      (sl_px_evt_t'(1) << EvTmrReadout);

  // Event payload, kept in one copy
  typedef struct packed {
    logic [CrcW-1:0]                crc;
    logic [HitCountW-1:0]           hits;
    logic                           truncated;
    logic                           mem_error;
    logic [Latency-1:0][GroupW-1:0] group;      // groups of the requests in flight
  } load_t;

  logic [FillW-1:0] level;
  logic [2:0][1:0] write;
  logic start;
  logic hit;
  logic due;
  logic trailer;
  logic mark;
  logic truncate;
  logic [SkipCountW-1:0] index;
  logic [GroupW-1:0] req_group;
  logic seq_mismatch;
  logic resync;

  load_t load_q;
  load_t load_d;
  sl_px_header_t header;
  sl_px_hit_word_t hit_word;
  sl_px_trailer_t trailer_word;
  logic [WordW-1:0] first_word;
  logic [WordW-1:0] crc_in;
  logic [CrcW-1:0] crc_next;
  logic [1:0][DataW-1:0] wdata;

  logic fifo_single;
  logic fifo_double;
  logic fifo_mismatch;
  logic counting;
  logic release_mismatch;
  sl_px_evt_t evt_d;
  sl_px_evt_t evt_q;

  // SEQUENCER
  sl_px_read_seq #(
      .CFG         (CFG),
      .event_t     (event_t),
      .mem_rd_req_t(mem_rd_req_t)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tick_i      (tick_i),
      .rcfg_i      (rcfg_i),
      .cmd_i       (cmd_i),
      .head_i      (head_i),
      .head_valid_i(head_valid_i),
      .level_i     (level),
      .rsp_double_i(mem_rd_rsp_i.double_err),
      .mem_rd_req_o(mem_rd_req_o),
      .pop_o       (pop_o),
      .write_o     (write),
      .start_o     (start),
      .hit_o       (hit),
      .due_o       (due),
      .trailer_o   (trailer),
      .mark_o      (mark),
      .truncate_o  (truncate),
      .index_o     (index),
      .req_group_o (req_group),
      .mismatch_o  (seq_mismatch)
  );

  assign resync = (cmd_i[0].resync & cmd_i[1].resync) | (cmd_i[1].resync & cmd_i[2].resync) |
      (cmd_i[0].resync & cmd_i[2].resync);

  // WORDS
  assign header = '{
          kind: WordHeader,
          zero: '0,
          number: head_i.skip ? head_i.number + EventW'(index) : head_i.number,
          bx: head_i.skip ? SkipBx : head_i.bx
      };

  assign hit_word = '{
          kind: WordHit,
          group: load_q.group[Latency-1],
          column: mem_rd_rsp_i.hit.column,
          row: mem_rd_rsp_i.hit.row,
          tot: mem_rd_rsp_i.hit.tot,
          offset: OffsetW'(mem_rd_rsp_i.hit.ts - head_i.crossing),
          zero: '0
      };

  // The CRC register enters the top byte of each 32-bit step. A header
  // starts from zero.
  assign first_word = start ? header : hit_word;
  assign crc_in = start ? first_word : first_word ^ {load_q.crc, (WordW - CrcW)'(0)};

  sl_crc8 #(
      .DATA_W(WordW),
      .POLY  (CrcPoly)
  ) u_crc (
      .data_i(crc_in),
      .crc_o (crc_next)
  );

  assign trailer_word = '{
          kind: WordTrailer,
          hits: load_q.hits + HitCountW'(hit),
          flags: '{
              skipped: head_i.skip,
              truncated: load_q.truncated,
              hits_lost: head_i.hits_lost,
              mem_error: head_i.mem_error || load_q.mem_error || (due && mem_rd_rsp_i.double_err),
              no_data: head_i.no_data,
              resync: resync
          },
          zero: '0,
          crc: hit ? crc_next : load_q.crc
      };

  always_comb begin
    wdata[0] = {1'b0, first_word};
    wdata[1] = {mark, trailer_word};
    if (!start && !hit) begin
      wdata[0] = wdata[1];
    end
  end

  // EVENT PAYLOAD
  always_comb begin
    load_d = load_q;
    load_d.group = {load_q.group[Latency-2:0], req_group};
    if (start) begin
      load_d.crc = crc_next;
      load_d.hits = '0;
      load_d.truncated = truncate;
      load_d.mem_error = 1'b0;
    end else begin
      if (hit) begin
        load_d.crc  = crc_next;
        load_d.hits = load_q.hits + 1'b1;
      end
      if (due && mem_rd_rsp_i.double_err) begin
        load_d.mem_error = 1'b1;
      end
      if (truncate) begin
        load_d.truncated = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      load_q <= '0;
    end else begin
      load_q <= load_d;
    end
  end

  // OUTPUT FIFO AND LINKS
  sl_px_out_fifo #(
      .CFG(CFG)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rst_vote_ni (rst_vote_ni),
      .tick_i      (tick_i),
      .write_i     (write),
      .wdata_i     (wdata),
      .level_o     (level),
      .out_data_o  (out_data_o),
      .out_strobe_o(out_strobe_o),
      .retire_o    (retire_o),
      .single_o    (fifo_single),
      .double_o    (fifo_double),
      .mismatch_o  (fifo_mismatch)
  );

  // RELEASE MASK
  sl_release_mask u_release (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .counting_o(counting),
      .mismatch_o(release_mismatch)
  );

  // EVENTS
  always_comb begin
    evt_d = '0;
    evt_d[EvEvent] = trailer;
    evt_d[EvBufSingle] = fifo_single;
    evt_d[EvBufDouble] = fifo_double;
    evt_d[EvTmrReadout] = counting && (seq_mismatch || fifo_mismatch || release_mismatch);
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt_o = evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_own_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) (evt_o & ~OwnEvents) == '0);
  // A response may also arrive after a RESYNC dropped its request.
  a_rsp_when_due :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) due |-> mem_rd_rsp_i.valid);
  a_hit_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) hit |-> !$isunknown(
      mem_rd_rsp_i.hit
  ));
`endif

endmodule
