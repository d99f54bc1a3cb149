// Shared configuration, constants and interface types of Shoreline-AE.
package sl_pkg;

  // SHARED DEFINITIONS
  import sl_prim_pkg::sl_ecc_bits;
  import sl_prim_pkg::sl_reg_req_t;
  import sl_prim_pkg::sl_reg_rsp_t;
  export sl_prim_pkg::*;

  // BUILD CONFIGURATION
  typedef struct packed {
    int unsigned num_links;       // input links
    int unsigned chan_per_link;   // channels per link word
    int unsigned num_out_links;   // output links
    int unsigned slot_cycles;     // core cycles per crossing
    int unsigned seq_w;           // crossing sequence counter width
    int unsigned bx_w;            // BX counter width
    int unsigned orbit_w;         // orbit counter width
    int unsigned hist_depth;      // crossing history, alignment buffer and delay line depth
    int unsigned stamp_w;         // stamp bits above the buffer address
    int unsigned num_tiles;
    int unsigned num_filters;     // filters per tile
    int unsigned num_latent;
    int unsigned num_lanes;       // MAC lanes
    int unsigned ring_depth;      // words per weight ring
    int unsigned conv_cycles;
    int unsigned dense_width;     // lanes per dense group
    int unsigned lanes_per_word;  // lanes in one weight SRAM word
    int unsigned wgroups;         // SRAM words per MAC cycle
    int unsigned bank_words;      // words in one weight bank
    int unsigned sram_words;
    int unsigned reload_window;   // crossings in the reload window
    int unsigned min_orbit;
    int unsigned pipe_depth;      // P, crossings from aligned read to output
    int unsigned warmup;          // crossings of empty output after the first slot
  } sl_cfg_t;

  localparam sl_cfg_t SL_CFG = '{
      num_links: 12,
      chan_per_link: 4,
      num_out_links: 6,
      slot_cycles: 11,
      seq_w: 8,
      bx_w: 12,
      orbit_w: 24,
      hist_depth: 16,
      stamp_w: 4,
      num_tiles: 3,
      num_filters: 8,
      num_latent: 16,
      num_lanes: 224,
      ring_depth: 11,
      conv_cycles: 4,
      dense_width: 14,
      lanes_per_word: 10,
      wgroups: 23,
      bank_words: 253,
      sram_words: 512,
      reload_window: 25,
      min_orbit: 64,
      pipe_depth: 5,
      warmup: 32
  };

  // DERIVED WIDTHS
  // Every unit imports the whole package and uses a part of it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned NumLinks = SL_CFG.num_links;
  localparam int unsigned NumChannels = SL_CFG.num_links * SL_CFG.chan_per_link;
  localparam int unsigned NumOutLinks = SL_CFG.num_out_links;
  localparam int unsigned NumTiles = SL_CFG.num_tiles;
  localparam int unsigned NumConv = SL_CFG.num_tiles * SL_CFG.num_filters;  // 24 tile-filter pairs
  localparam int unsigned NumConvOut = NumConv * SL_CFG.conv_cycles;  // 96 activations
  localparam int unsigned NumLatent = SL_CFG.num_latent;
  localparam int unsigned NumLanes = SL_CFG.num_lanes;
  localparam int unsigned NumGroups = SL_CFG.wgroups;
  localparam int unsigned CycleW = 4;
  localparam int unsigned SeqW = SL_CFG.seq_w;
  localparam int unsigned BxW = SL_CFG.bx_w;
  localparam int unsigned OrbitW = SL_CFG.orbit_w;
  localparam int unsigned HistAw = $clog2(SL_CFG.hist_depth);
  localparam int unsigned StampW = SL_CFG.stamp_w;
  localparam int unsigned GroupW = $clog2(SL_CFG.wgroups);
  localparam int unsigned SramAw = $clog2(SL_CFG.sram_words);
  localparam int unsigned LinkW = 32;
  localparam int unsigned FrameW = 192;
  localparam int unsigned ChanW = 8;  // compressed channel code
  localparam int unsigned ValueW = 22;  // decoded channel value
  localparam int unsigned SumW = 28;
  localparam int unsigned FeatW = 8;
  localparam int unsigned WeightW = 6;
  localparam int unsigned RingWordW = 7;  // weight and parity
  localparam int unsigned ProdW = 14;
  localparam int unsigned ConvAccW = 18;
  localparam int unsigned DenseAccW = 21;
  localparam int unsigned ActW = 8;
  localparam int unsigned LatentW = 9;
  localparam int unsigned BiasW = 16;
  localparam int unsigned ShiftW = 4;
  localparam int unsigned EnergyW = 15;
  localparam int unsigned StatusW = 12;
  localparam int unsigned L1W = 13;
  localparam int unsigned ThreshW = 16;
  localparam int unsigned LatencyW = 5;
  localparam int unsigned AlignW = 4;
  localparam int unsigned WordW = 64;  // weight SRAM data bits
  localparam int unsigned NumEvents = 20;
  /* verilator lint_on UNUSEDPARAM */

  // SLOT PHASES (crossing cycle numbers)
  localparam logic [CycleW-1:0] CycAlignRead = 4'd0;
  localparam logic [CycleW-1:0] CycMac0 = 4'd7;  // crossing cycle of MAC cycle 0
  localparam logic [CycleW-1:0] CycFcmdSample0 = 4'd4;
  localparam logic [CycleW-1:0] CycFcmdDecode = 4'd7;
  localparam logic [CycleW-1:0] CycDlineRead = 4'd9;
  localparam logic [CycleW-1:0] CycOut = 4'd0;

  // FAST COMMANDS
  typedef enum logic [1:0] {
    CmdNone,
    CmdOrbitStart,
    CmdLinkReset,
    CmdCounterReset
  } sl_cmd_e;

  // LINK PROTOCOL
  localparam logic [LinkW-1:0] SyncWord = 32'h25C3_1E5B;

  // FRAME LAYOUT (bit positions in the 192-bit frame)
  localparam int unsigned FrameTagLsb = 180;
  localparam int unsigned FrameStatusLsb = 168;
  localparam int unsigned FrameAnomalyBit = 167;
  localparam int unsigned FrameLatentMsb = 166;  // latent g at [166-9g -: 9]
  localparam int unsigned FrameEnergyLsb = 8;
  localparam int unsigned FrameCrcLsb = 0;
  localparam logic [7:0] CrcPoly = 8'h1D;  // x^8 + x^4 + x^3 + x^2 + 1

  // STATUS BITS
  localparam int unsigned StEmpty = 0;
  localparam int unsigned StNotLoaded = 1;
  localparam int unsigned StReload = 2;
  localparam int unsigned StSync = 3;
  localparam int unsigned StStamp = 4;
  localparam int unsigned StLaneDown = 5;
  localparam int unsigned StLaneErr = 6;
  localparam int unsigned StZeroSum = 7;
  localparam int unsigned StSaturated = 8;
  localparam int unsigned StWeightErr = 9;
  localparam int unsigned StOrbitErr = 10;
  localparam int unsigned StSetId = 11;

  // UPSET AND ERROR EVENTS (index into the event vector and the counter block)
  localparam int unsigned EvTmrTiming = 0;
  localparam int unsigned EvTmrAlign = 1;
  localparam int unsigned EvTmrNorm = 2;
  localparam int unsigned EvTmrMac = 3;
  localparam int unsigned EvTmrStore = 4;
  localparam int unsigned EvTmrFrame = 5;
  localparam int unsigned EvTmrSlow = 6;
  localparam int unsigned EvSramSingle = 7;
  localparam int unsigned EvSramDouble = 8;
  localparam int unsigned EvAlignEcc = 9;
  localparam int unsigned EvDlineEcc = 10;
  localparam int unsigned EvRingRepair = 11;
  localparam int unsigned EvFcmdCorrected = 12;
  localparam int unsigned EvFcmdDetected = 13;
  localparam int unsigned EvOrbitError = 14;
  localparam int unsigned EvLockLoss = 15;
  localparam int unsigned EvStampMismatch = 16;
  localparam int unsigned EvDropped = 17;
  localparam int unsigned EvHistEcc = 18;
  localparam int unsigned EvPhaseError = 19;

  typedef logic [NumEvents-1:0] sl_evt_t;

  // TRIPLICATED TIMEBASE
  typedef struct packed {
    logic [CycleW-1:0] cyc;  // crossing cycle, 0 to 10
    logic [SeqW-1:0]   seq;  // crossing sequence number
    logic              run;  // slots are running
  } sl_tick_t;

  // ACTIVE TIMING CONFIGURATION
  typedef struct packed {
    logic [LatencyW-1:0] latency;    // L
    logic [AlignW-1:0]   align;      // A
    logic [BxW-1:0]      orbit_len;  // N
  } sl_tcfg_t;

  // CROSSING RECORD
  typedef struct packed {
    logic [BxW-1:0] bx;
    logic           sync;       // last crossing of its orbit, BX == N-1
    logic           orbit_err;  // BX forced to 0 by an unexpected ORBIT_START
  } sl_xrec_t;

  // MAC SLOT WEIGHT STATE
  typedef enum logic [1:0] {
    SlotUnloaded = 2'd0,
    SlotReload = 2'd1,
    SlotSet0 = 2'd2,
    SlotSet1 = 2'd3
  } sl_slot_e;

  // PER-CROSSING CONTEXT (datapath)
  typedef struct packed {
    logic [BxW-1:0] tag;
    logic sync;
    logic orbit_err;
    logic lane_down;
    logic lane_err;
    logic zero_sum;
    logic saturated;
    logic weight_err;
    logic [1:0] slot;  // sl_slot_e of the convolution slot, then merged with the dense slot
    logic [EnergyW-1:0] energy;
  } sl_ctx_t;

  // PAYLOAD TYPES
  // A unit declares its payload ports as sl_types #(CFG)::<type>, so a
  // reduced CFG resizes them. They are not type parameters, and the package
  // does not alias them, because Verilator 5.052 stops with an internal error
  // on both.
  /* verilator lint_off DECLFILENAME */
  class sl_types #(
      parameter sl_cfg_t CFG = SL_CFG
  );
    localparam int unsigned Pairs = CFG.num_tiles * CFG.num_filters;
    localparam int unsigned Channels = CFG.num_links * CFG.chan_per_link;
    localparam int unsigned GroupBits = $clog2(CFG.wgroups);

    // frame configuration, shadow and active copies
    typedef struct packed {
      logic [ShiftW-1:0]                      norm_scale;   // k
      logic [ShiftW-1:0]                      conv_shift;
      logic [ShiftW-1:0]                      dense_shift;
      logic [Pairs-1:0][BiasW-1:0]            conv_bias;    // index 8t+k
      logic [CFG.num_latent-1:0][BiasW-1:0]   dense_bias;
      logic [CFG.num_latent-1:0][LatentW-1:0] latent_ref;
      logic [ThreshW-1:0]                     threshold;
    } fcfg_t;

    typedef struct packed {
      logic [CFG.num_links-1:0][LinkW-1:0] word;  // zero for lanes that read as zero
      sl_ctx_t ctx;
    } aligned_t;

    typedef struct packed {
      logic [Channels-1:0][FeatW-1:0] feat;  // channel c = 16t + 4y + x
      sl_ctx_t ctx;
    } feat_t;

    typedef struct packed {
      logic [CFG.num_latent-1:0][DenseAccW-1:0] acc;  // signed dense accumulators
      sl_ctx_t ctx;
    } acc_t;

    // weight store to MAC array
    typedef struct packed {
      logic [2:0]                                   valid;  // three copies
      logic [2:0][GroupBits-1:0]                    group;  // three copies
      logic [CFG.lanes_per_word-1:0][RingWordW-1:0] word;
    } wbus_t;

    // ring repair request, MAC array to weight store
    typedef struct packed {
      logic valid;
      logic [GroupBits-1:0] group;
    } repair_t;
  endclass
  /* verilator lint_on DECLFILENAME */

  // LANE STATUS
  typedef struct packed {
    logic              locked;
    logic              refused;       // SYNC found with D >= A
    logic [3:0]        delay;         // D in crossings
    logic [4:0]        rotation;
    logic [CycleW-1:0] strobe_cycle;
  } sl_lane_status_t;

  // WEIGHT WINDOW (register file to weight store)
  typedef struct packed {
    logic              valid;  // held until done
    logic              write;
    logic [SramAw-1:0] addr;   // bit 8 is the bank
    logic [WordW-1:0]  wdata;
  } sl_wreq_t;

  typedef struct packed {
    logic             done;        // one-cycle pulse
    logic             refused;     // write to the active bank
    logic             single_err;
    logic             double_err;
    logic [WordW-1:0] rdata;
  } sl_wrsp_t;

  // COMMIT HANDSHAKE (sl_timing and sl_weight_store, three copies of each pulse)
  typedef struct packed {
    logic [2:0] check;  // scan the shadow bank for double errors
    logic [2:0] swap;   // swap banks and start the loader
  } sl_store_cmd_t;

  typedef struct packed {
    logic [2:0] check_done;
    logic [2:0] check_fail;
    logic [2:0] load_done;
    logic [2:0] load_fail;
    logic [2:0] copy_done;
    logic [2:0] active_bank;
    logic [2:0] init_done;
  } sl_store_sts_t;

  // COMMIT STATUS (sl_timing to sl_slow_ctrl)
  typedef enum logic [2:0] {
    CommitIdle,
    CommitCheck,
    CommitArmed,
    CommitLoad,
    CommitSwitch,
    CommitCopy
  } sl_commit_e;

  // OUTPUT FRAME AND DELAY-LINE ENTRY
  localparam int unsigned CrcW = 8;

  typedef struct packed {
    logic [BxW-1:0] tag;
    logic [StatusW-1:0] status;
    logic anomaly;
    logic [NumLatent-1:0][LatentW-1:0] latent;  // code g at index NumLatent-1-g
    logic [EnergyW-1:0] energy;
    logic [CrcW-1:0] crc;
  } sl_frame_t;

  typedef struct packed {
    logic valid;
    logic [StampW-1:0] stamp;  // bits 7:4 of the sender crossing
    sl_frame_t frame;
  } sl_dline_entry_t;

  // SLOW CONTROL
  // Used by the slow-control unit only.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CounterW = 16;  // upset counter width
  localparam int unsigned I2cFilterCycles = 24;  // spike filter, 54.5 ns
  localparam logic [3:0] I2cAddrHigh = 4'b0110;  // upper target address bits
  /* verilator lint_on UNUSEDPARAM */

  // WEIGHT STORE PORT OPERATIONS
  typedef enum logic [3:0] {
    StoreOpNone,
    StoreOpInit,
    StoreOpLoad,
    StoreOpRepair,
    StoreOpCheck,
    StoreOpCopyRead,
    StoreOpCopyWrite,
    StoreOpWinRead,
    StoreOpWinWrite,
    StoreOpScrubRead,
    StoreOpScrubWrite
  } sl_store_op_e;

endpackage
