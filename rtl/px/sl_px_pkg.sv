// Configuration, constants and interface types of Shoreline-PX.
package sl_px_pkg;

  import sl_prim_pkg::sl_ecc_bits;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned num_groups;      // column groups, one drain port each
    int unsigned mem_words;       // hit-memory records per group
    int unsigned ts_w;            // timestamp and crossing sequence width
    int unsigned count_slots;     // per-timestamp count entries per lane
    int unsigned in_fifo_depth;   // lane input FIFO records
    int unsigned queue_depth;     // trigger queue entries
    int unsigned skip_runs;       // skip FIFO runs
    int unsigned out_fifo_depth;  // output FIFO words
    int unsigned num_out_links;
    int unsigned slot_cycles;     // core cycles per crossing
  } sl_px_cfg_t;

  localparam sl_px_cfg_t SL_PX_CFG = '{
      num_groups: 8,
      mem_words: 512,
      ts_w: 9,
      count_slots: 32,
      in_fifo_depth: 8,
      queue_depth: 32,
      skip_runs: 4,
      out_fifo_depth: 16,
      num_out_links: 4,
      slot_cycles: 8
  };

  // WIDTHS
  localparam int unsigned NumGroups = SL_PX_CFG.num_groups;
  localparam int unsigned NumOutLinks = SL_PX_CFG.num_out_links;
  localparam int unsigned GroupW = $clog2(SL_PX_CFG.num_groups);
  localparam int unsigned TsW = SL_PX_CFG.ts_w;
  localparam int unsigned MemAw = $clog2(SL_PX_CFG.mem_words);
  localparam int unsigned PtrW = MemAw + 1;  // address and wrap bit
  localparam int unsigned CountW = MemAw + 1;  // records of one timestamp, up to mem_words
  localparam int unsigned SlotAw = $clog2(SL_PX_CFG.count_slots);
  localparam int unsigned QueueAw = $clog2(SL_PX_CFG.queue_depth);
  localparam int unsigned LevelW = QueueAw + 1;  // queue occupancy and busy level
  localparam int unsigned CycleW = 3;
  localparam int unsigned BxW = 12;
  localparam int unsigned OrbitW = 24;
  localparam int unsigned EventW = 16;  // event number
  localparam int unsigned SkipCountW = 16;
  localparam int unsigned SinceW = 10;  // crossings since the start, saturating
  localparam int unsigned LatencyW = 9;
  localparam int unsigned WindowW = 3;
  localparam int unsigned DrainW = 5;
  localparam int unsigned LimitW = 10;
  localparam int unsigned HitCountW = 10;
  localparam int unsigned ColumnW = 3;
  localparam int unsigned RowW = 9;
  localparam int unsigned TotW = 4;
  localparam int unsigned OffsetW = 2;
  localparam int unsigned WordW = 32;  // output link word
  localparam int unsigned CrcW = 8;

  // LIMITS OF THE RUN CONFIGURATION
  localparam int unsigned LatencyMin = 16;
  localparam int unsigned LatencyMax = 500;
  localparam int unsigned WindowMax = 4;
  localparam int unsigned DrainMax = 24;
  localparam int unsigned LatencyMargin = 3;  // L >= D + W + 3
  localparam int unsigned OrbitMin = 16;
  localparam logic [BxW-1:0] SkipBx = 12'hFFF;  // label of a skipped trigger

  // SLOT SCHEDULE
  localparam logic [CycleW-1:0] CycFcmdSample0 = 3'd4;
  localparam logic [CycleW-1:0] CycFcmdDecode = 3'd7;
  localparam logic [CycleW-1:0] CycCloseRead = 3'd3;  // lanes read the closing count
  localparam logic [CycleW-1:0] CycCloseValid = 3'd4;  // closing counts on close_o
  localparam int unsigned MemReadLatency = 2;  // hit-memory read request to record
  localparam int unsigned TableReadLatency = 2;  // table read request to row
  localparam logic [CycleW-1:0] CycTableWrite = 3'd6;  // closing write of the table

  // HIT RECORD AT THE DRAIN PORT
  typedef struct packed {
    logic [TsW-1:0]     ts;
    logic [ColumnW-1:0] column;
    logic [RowW-1:0]    row;
    logic [TotW-1:0]    tot;
  } sl_px_hit_t;

  localparam int unsigned HitW = $bits(sl_px_hit_t);  // 25
  localparam int unsigned HitCodeW = HitW + sl_ecc_bits(HitW);  // 31
  localparam int unsigned MemWordW = 32;  // stored code, bit 31 zero

  // RUN CONFIGURATION (shadow registers, applied at reset and RESYNC)
  typedef struct packed {
    logic [LatencyW-1:0]  latency;     // L
    logic [WindowW-1:0]   window;      // W
    logic [DrainW-1:0]    drain;       // D
    logic [NumGroups-1:0] group_mask;  // 1 enables a group
    logic [LimitW-1:0]    size_limit;  // hits per event
    logic [LevelW-1:0]    busy_level;
    logic [BxW-1:0]       orbit_len;
  } sl_px_rcfg_t;

  localparam sl_px_rcfg_t RcfgReset = '{
      latency: LatencyW'(400),
      window: WindowW'(2),
      drain: DrainW'(16),
      group_mask: '1,
      size_limit: '1,
      busy_level: LevelW'(24),
      orbit_len: BxW'(3564)
  };

  // SLOT TICK (one copy per TMR copy of each receiver)
  typedef struct packed {
    logic              running;  // the slot counter runs
    logic [CycleW-1:0] cyc;
    logic [TsW-1:0]    seq;      // crossing sequence number mod 512
    logic [SinceW-1:0] since;    // crossings since the start, saturating
  } sl_px_tick_t;

  // COMMAND PULSES (cycle 0 of the crossing after the decode)
  typedef struct packed {
    logic resync;
    logic counter_reset;
  } sl_px_cmd_t;

  // CLOSING REQUEST (timing to lanes and table, valid in every cycle of a crossing)
  typedef struct packed {
    logic           valid;  // row b is at or after the start
    logic [TsW-1:0] row;    // b = c - D - 1
  } sl_px_close_t;

  // CLOSING COUNTS (lanes to table, from CycCloseValid to the end of the crossing)
  typedef struct packed {
    logic [NumGroups-1:0][CountW-1:0] count;
    logic [NumGroups-1:0]             lost;
    logic [NumGroups-1:0]             bad;    // count lost to a double error
  } sl_px_counts_t;

  // TRIGGER (timing to trigger unit, cycle 0 of the crossing after the decode)
  typedef struct packed {
    logic              valid;
    logic [TsW-1:0]    crossing;  // t = c - L, c the decode crossing
    logic [EventW-1:0] number;
  } sl_px_trig_t;

  // BX TABLE ROW
  typedef struct packed {
    logic [NumGroups-1:0][PtrW-1:0] ends;     // after the last record with ts up to the row
    logic [NumGroups-1:0]           lost;
    logic [BxW-1:0]                 bx;
    logic                           suspect;  // closed after a lost count, until RESYNC
  } sl_px_row_t;

  localparam int unsigned RowDataW = $bits(sl_px_row_t);  // 101

  // TABLE READ PORT (trigger unit to table)
  typedef struct packed {
    logic           valid;
    logic [TsW-1:0] row;
  } sl_px_row_req_t;

  typedef struct packed {
    logic       valid;
    sl_px_row_t row;
    logic       written;     // the row was written since the start
    logic       double_err;
  } sl_px_row_rsp_t;

  // QUEUE ENTRY
  typedef struct packed {
    logic [PtrW-1:0] start;
    logic [PtrW-1:0] stop;   // one past the last record
  } sl_px_range_t;

  typedef struct packed {
    logic                           skip;       // run of skipped triggers
    logic [EventW-1:0]              number;     // first number of a run
    logic [SkipCountW-1:0]          count;      // triggers in a run
    logic [BxW-1:0]                 bx;
    logic [TsW-1:0]                 crossing;   // t
    logic                           no_data;
    logic                           hits_lost;
    logic                           mem_error;  // table row lost to a double error
    logic [NumGroups-1:0][PtrW-1:0] start;
    logic [NumGroups-1:0][PtrW-1:0] stop;
  } sl_px_event_t;

  // HIT-MEMORY PORTS
  typedef struct packed {
    logic                valid;
    logic [MemAw-1:0]    addr;
    logic [HitCodeW-1:0] code;
  } sl_px_mem_wr_t;

  typedef struct packed {
    logic              valid;
    logic [GroupW-1:0] group;
    logic [MemAw-1:0]  addr;
  } sl_px_mem_rd_req_t;

  typedef struct packed {
    logic       valid;
    sl_px_hit_t hit;
    logic       single_err;
    logic       double_err;
  } sl_px_mem_rd_rsp_t;

  // OUTPUT WORDS
  typedef enum logic [1:0] {
    WordIdle    = 2'b00,
    WordHeader  = 2'b01,
    WordHit     = 2'b10,
    WordTrailer = 2'b11
  } sl_px_word_e;

  localparam logic [WordW-1:0] IdleWord = 32'h2AAA_AAAA;
  localparam logic [CrcW-1:0] CrcPoly = 8'h1D;  // x^8 + x^4 + x^3 + x^2 + 1

  typedef struct packed {
    sl_px_word_e       kind;
    logic [1:0]        zero;
    logic [EventW-1:0] number;
    logic [BxW-1:0]    bx;
  } sl_px_header_t;

  typedef struct packed {
    sl_px_word_e        kind;
    logic [GroupW-1:0]  group;
    logic [ColumnW-1:0] column;
    logic [RowW-1:0]    row;
    logic [TotW-1:0]    tot;
    logic [OffsetW-1:0] offset;
    logic [8:0]         zero;
  } sl_px_hit_word_t;

  typedef struct packed {
    logic skipped;
    logic truncated;
    logic hits_lost;
    logic mem_error;
    logic no_data;
    logic resync;
  } sl_px_flags_t;

  typedef struct packed {
    sl_px_word_e          kind;
    logic [HitCountW-1:0] hits;
    sl_px_flags_t         flags;
    logic [5:0]           zero;
    logic [CrcW-1:0]      crc;
  } sl_px_trailer_t;

  // COUNTER EVENTS
  localparam int unsigned EvLate = 0;  // 0 to 7, per group
  localparam int unsigned EvOrder = 8;  // 8 to 15
  localparam int unsigned EvFull = 16;  // 16 to 23
  localparam int unsigned EvTrigger = 24;
  localparam int unsigned EvSkipped = 25;
  localparam int unsigned EvEvent = 26;
  localparam int unsigned EvSkipLost = 27;
  localparam int unsigned EvMemSingle = 28;
  localparam int unsigned EvMemDouble = 29;
  localparam int unsigned EvBufSingle = 30;
  localparam int unsigned EvBufDouble = 31;
  localparam int unsigned EvTmrTiming = 32;
  localparam int unsigned EvTmrHitIn = 33;
  localparam int unsigned EvTmrTable = 34;
  localparam int unsigned EvTmrTrigger = 35;
  localparam int unsigned EvTmrReadout = 36;
  localparam int unsigned EvTmrSlow = 37;
  localparam int unsigned EvFcmdCorrected = 38;
  localparam int unsigned EvFcmdDetected = 39;
  localparam int unsigned EvOrbitError = 40;
  localparam int unsigned EvPhaseError = 41;
  localparam int unsigned EvResync = 42;
  localparam int unsigned NumEvents = 43;
  localparam int unsigned NumCounters = NumEvents + 2;  // and two sums at RESYNC
  localparam int unsigned CntDiscardedHits = 43;
  localparam int unsigned CntDiscardedEntries = 44;

  typedef logic [NumEvents-1:0] sl_px_evt_t;

  // SLOW CONTROL
  localparam int unsigned CounterW = 16;  // saturating counters and the numbers added at RESYNC

endpackage
