// Triplicated register file of the pixel block behind the I2C target.
module sl_px_regfile
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type reg_req_t = sl_prim_pkg::sl_reg_req_t,
    parameter type reg_rsp_t = sl_prim_pkg::sl_reg_rsp_t
) (
    input  logic                                        clk_i,
    input  logic        [            2:0]               rst_ni,
    input  reg_req_t                                    req_i,
    output reg_rsp_t                                    rsp_o,
    input  logic                                        running_i,
    input  logic                                        busy_i,
    input  logic        [     LevelW-1:0]               queue_level_i,
    input  logic        [        BxW-1:0]               bx_i,
    input  logic        [     OrbitW-1:0]               orbit_i,
    input  logic        [     EventW-1:0]               event_count_i,
    input  sl_px_rcfg_t [            2:0]               rcfg_i,
    input  logic                                        cfg_refused_i,
    input  logic                                        skip_lost_i,
    input  logic                                        lost_count_i,
    input  logic        [NumCounters-1:0][CounterW-1:0] count_i,
    output logic                                        clear_counters_o,
    output sl_px_rcfg_t                                 rcfg_shadow_o,
    output logic                                        mismatch_o
);

  // REGISTER ADDRESSES
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0001;
  localparam logic [15:0] AddrControl = 16'h0002;
  localparam logic [15:0] AddrStatus = 16'h0003;
  localparam logic [15:0] AddrError = 16'h0005;
  localparam logic [15:0] AddrLatency = 16'h0010;
  localparam logic [15:0] AddrWindow = 16'h0012;
  localparam logic [15:0] AddrDrain = 16'h0013;
  localparam logic [15:0] AddrGroupMask = 16'h0014;
  localparam logic [15:0] AddrSizeLimit = 16'h0016;
  localparam logic [15:0] AddrBusyLevel = 16'h0018;
  localparam logic [15:0] AddrOrbitLen = 16'h001A;
  localparam logic [15:0] AddrBx = 16'h0040;
  localparam logic [15:0] AddrOrbitCount = 16'h0042;
  localparam logic [15:0] AddrEventCount = 16'h0046;
  localparam logic [15:0] AddrQueueLevel = 16'h0048;
  localparam logic [15:0] AddrCounter = 16'h0300;
  localparam logic [7:0] ActiveOffset = 8'h40;  // ACTIVE_* above the shadow address

  localparam logic [15:0] AddrCounterLast = AddrCounter + 16'(2 * NumCounters - 1);
  localparam logic [7:0] PageGlobal = 8'h00;
  localparam logic [7:0] PageCounter = 8'h03;

  // REGISTER VALUES
  localparam logic [7:0] IdValue = 8'h50;
  localparam logic [7:0] VersionValue = 8'h01;

  localparam int unsigned CtrlClearCounters = 1;
  localparam int unsigned CtrlClearErrors = 2;

  localparam int unsigned ErrConfigRefused = 0;
  localparam int unsigned ErrSkipOverflow = 1;
  localparam int unsigned ErrResyncNeeded = 2;
  localparam int unsigned ErrUnmapped = 7;

  typedef enum logic [1:0] {
    KindUnmapped,
    KindRo,
    KindWo,
    KindShadow
  } kind_e;

  // Upper bytes held by a read of the lowest byte
  typedef struct packed {
    logic [BxW-1:8] bx;
    logic [OrbitW-1:8] orbit;
    logic [EventW-1:8] number;
    logic [NumCounters-1:0][CounterW-1:8] count;
  } capture_t;

  function automatic logic is_config(input logic [7:0] offset);
    return offset inside {[AddrLatency[7:0] : AddrGroupMask[7:0]],
                          [AddrSizeLimit[7:0] : AddrBusyLevel[7:0]],
                          AddrOrbitLen[7:0], AddrOrbitLen[7:0] + 8'd1};
  endfunction

  function automatic kind_e decode(input logic [15:0] addr);
    if (addr[15:8] == PageGlobal) begin
      if (addr[7:0] == AddrControl[7:0]) begin
        return KindWo;
      end
      if (is_config(addr[7:0])) begin
        return KindShadow;
      end
      if (is_config(
              addr[7:0] - ActiveOffset
          ) || addr[7:0] inside {AddrId[7:0], AddrVersion[7:0], AddrStatus[7:0], AddrError[7:0],
                                 [AddrBx[7:0] : AddrOrbitCount[7:0] + 8'd2],
                                 [AddrEventCount[7:0] : AddrQueueLevel[7:0]]}) begin
        return KindRo;
      end
    end
    if (addr inside {[AddrCounter : AddrCounterLast]}) begin
      return KindRo;
    end
    return KindUnmapped;
  endfunction

  // Byte of a run configuration at its shadow offset
  function automatic logic [7:0] config_byte(input sl_px_rcfg_t rcfg, input logic [7:0] offset);
    case (offset)
      AddrLatency[7:0]: return rcfg.latency[7:0];
      AddrLatency[7:0] + 8'd1: return 8'(rcfg.latency[LatencyW-1:8]);
      AddrWindow[7:0]: return 8'(rcfg.window);
      AddrDrain[7:0]: return 8'(rcfg.drain);
      AddrGroupMask[7:0]: return 8'(rcfg.group_mask);
      AddrSizeLimit[7:0]: return rcfg.size_limit[7:0];
      AddrSizeLimit[7:0] + 8'd1: return 8'(rcfg.size_limit[LimitW-1:8]);
      AddrBusyLevel[7:0]: return 8'(rcfg.busy_level);
      AddrOrbitLen[7:0]: return rcfg.orbit_len[7:0];
      AddrOrbitLen[7:0] + 8'd1: return 8'(rcfg.orbit_len[BxW-1:8]);
      default: return '0;
    endcase
  endfunction

  sl_px_rcfg_t shadow_q;
  sl_px_rcfg_t shadow_d;
  logic [7:0] error;
  capture_t capture_q;
  capture_t capture_d;
  logic [2:0] tmr_mismatch;

  sl_px_rcfg_t active;
  kind_e kind;
  logic rd;
  logic wr;
  logic rd_unmapped;
  logic wr_unmapped;
  logic control_we;
  logic [7:0] error_set;
  logic [7:0] offset;
  logic [7:0] global_rdata;
  logic [7:0] counter_rdata;
  logic [7:0] rdata;

  // VOTED INPUTS
  /* verilator lint_off PINCONNECTEMPTY */
  // Input copies are checked by the unit that drives them.
  sl_voter #(
      .WIDTH($bits(sl_px_rcfg_t))
  ) u_active_vote (
      .in_i      (rcfg_i),
      .out_o     (active),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ACCESS DECODE
  assign kind = decode(req_i.addr);
  assign rd = req_i.valid && !req_i.write;
  assign wr = req_i.valid && req_i.write;
  assign rd_unmapped = rd && kind == KindUnmapped;
  assign wr_unmapped = wr && kind inside {KindUnmapped, KindRo};
  assign control_we = wr && req_i.addr == AddrControl;
  assign clear_counters_o = control_we && req_i.wdata[CtrlClearCounters];
  assign offset = req_i.addr[7:0];

  // SHADOW REGISTERS
  // Unimplemented bits are dropped on write and read as zero.
  always_comb begin
    shadow_d = shadow_q;
    if (wr && kind == KindShadow) begin
      case (offset)
        AddrLatency[7:0]: shadow_d.latency[7:0] = req_i.wdata;
        AddrLatency[7:0] + 8'd1: shadow_d.latency[LatencyW-1:8] = req_i.wdata[LatencyW-9:0];
        AddrWindow[7:0]: shadow_d.window = req_i.wdata[WindowW-1:0];
        AddrDrain[7:0]: shadow_d.drain = req_i.wdata[DrainW-1:0];
        AddrGroupMask[7:0]: shadow_d.group_mask = req_i.wdata[NumGroups-1:0];
        AddrSizeLimit[7:0]: shadow_d.size_limit[7:0] = req_i.wdata;
        AddrSizeLimit[7:0] + 8'd1: shadow_d.size_limit[LimitW-1:8] = req_i.wdata[LimitW-9:0];
        AddrBusyLevel[7:0]: shadow_d.busy_level = req_i.wdata[LevelW-1:0];
        AddrOrbitLen[7:0]: shadow_d.orbit_len[7:0] = req_i.wdata;
        AddrOrbitLen[7:0] + 8'd1: shadow_d.orbit_len[BxW-1:8] = req_i.wdata[BxW-9:0];
        default: ;
      endcase
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      ($bits(sl_px_rcfg_t)),
      .RESET_VALUE(RcfgReset)
  ) u_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: shadow_d}),
      .q_o       (shadow_q),
      .copies_o  (),
      .mismatch_o(tmr_mismatch[0])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // STICKY ERRORS
  always_comb begin
    error_set = '0;
    error_set[ErrConfigRefused] = cfg_refused_i;
    error_set[ErrSkipOverflow] = skip_lost_i;
    error_set[ErrResyncNeeded] = lost_count_i;
    error_set[ErrUnmapped] = rd_unmapped || wr_unmapped;
  end

  sl_error_reg #(
      .WIDTH(8)
  ) u_error (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .set_i     (error_set),
      .clear_i   (control_we && req_i.wdata[CtrlClearErrors]),
      .error_o   (error),
      .mismatch_o(tmr_mismatch[1])
  );

  // CAPTURE FOR ATOMIC READS
  always_comb begin
    capture_d = capture_q;
    if (rd) begin
      if (req_i.addr == AddrBx) begin
        capture_d.bx = bx_i[BxW-1:8];
      end
      if (req_i.addr == AddrOrbitCount) begin
        capture_d.orbit = orbit_i[OrbitW-1:8];
      end
      if (req_i.addr == AddrEventCount) begin
        capture_d.number = event_count_i[EventW-1:8];
      end
      for (int i = 0; i < NumCounters; i++) begin
        if (req_i.addr == AddrCounter + 16'(2 * i)) begin
          capture_d.count[i] = count_i[i][CounterW-1:8];
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH($bits(capture_t))
  ) u_capture (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: capture_d}),
      .q_o       (capture_q),
      .copies_o  (),
      .mismatch_o(tmr_mismatch[2])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // READ VIEWS
  always_comb begin
    global_rdata = '0;
    if (is_config(offset)) begin
      global_rdata = config_byte(shadow_q, offset);
    end else if (is_config(offset - ActiveOffset)) begin
      global_rdata = config_byte(active, offset - ActiveOffset);
    end else begin
      case (offset)
        AddrId[7:0]: global_rdata = IdValue;
        AddrVersion[7:0]: global_rdata = VersionValue;
        AddrStatus[7:0]: global_rdata = {6'b0, busy_i, running_i};
        AddrError[7:0]: global_rdata = error;
        AddrBx[7:0]: global_rdata = bx_i[7:0];
        AddrBx[7:0] + 8'd1: global_rdata = 8'(capture_q.bx);
        AddrOrbitCount[7:0]: global_rdata = orbit_i[7:0];
        AddrOrbitCount[7:0] + 8'd1: global_rdata = capture_q.orbit[15:8];
        AddrOrbitCount[7:0] + 8'd2: global_rdata = capture_q.orbit[OrbitW-1:16];
        AddrEventCount[7:0]: global_rdata = event_count_i[7:0];
        AddrEventCount[7:0] + 8'd1: global_rdata = capture_q.number;
        AddrQueueLevel[7:0]: global_rdata = 8'(queue_level_i);
        default: ;
      endcase
    end
  end

  // The counter page is decoded from the offset instead of through a byte
  // array, which Verilator rebuilds whenever a counter changes.
  always_comb begin
    counter_rdata = '0;
    for (int i = 0; i < NumCounters; i++) begin
      if (offset == 8'(2 * i)) begin
        counter_rdata = count_i[i][7:0];
      end
      if (offset == 8'(2 * i + 1)) begin
        counter_rdata = capture_q.count[i];
      end
    end
  end

  // READ DATA
  // Unmapped and write-only addresses read as zero.
  always_comb begin
    rdata = '0;
    if (kind == KindRo || kind == KindShadow) begin
      rdata = req_i.addr[15:8] == PageCounter ? counter_rdata : global_rdata;
    end
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.rdata = rd ? rdata : '0;
    rsp_o.err = rd_unmapped || wr_unmapped;
  end

  // OUTPUTS
  assign rcfg_shadow_o = shadow_q;
  assign mismatch_o = |tmr_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CFG.num_groups <= 8 && CFG.queue_depth < 2 ** LevelW)
    else $error("sl_px_regfile: GROUP_MASK and QUEUE_LEVEL are one byte each");
  end

  a_shadow_on_write :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    !(wr && kind == KindShadow) |=> $stable(
      shadow_q
  ));
  a_unmapped_flag :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    rd_unmapped || wr_unmapped |=> error[ErrUnmapped]);
  a_rdata_zero :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    rd_unmapped |-> rsp_o.rdata == '0);
`endif

endmodule
