// Triplicated register file behind the I2C target.
module sl_regfile
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    parameter type reg_req_t = sl_reg_req_t,
    parameter type reg_rsp_t = sl_reg_rsp_t,
    parameter type wreq_t = sl_wreq_t,
    parameter type wrsp_t = sl_wrsp_t
) (
    input  logic                                                    clk_i,
    input  logic                  [              2:0]               rst_ni,
    input  reg_req_t                                                req_i,
    output reg_rsp_t                                                rsp_o,
    input  sl_lane_status_t       [CFG.num_links-1:0]               lane_status_i,
    input  sl_commit_e                                              commit_i,
    input  logic                  [              2:0]               pending_i,
    input  logic                  [              1:0]               commit_err_i,
    input  logic                                                    loaded_i,
    input  logic                                                    set_id_i,
    input  logic                                                    running_i,
    input  logic                  [          BxW-1:0]               bx_i,
    input  logic                  [       OrbitW-1:0]               orbit_i,
    input  sl_tcfg_t              [              2:0]               tcfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank and initialization flags are shown in STATUS.
    input  sl_store_sts_t                                           store_sts_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [    NumEvents-1:0][CounterW-1:0] count_i,
    input  wrsp_t                                                   wrsp_i,
    output logic                                                    clear_counters_o,
    output sl_types#(CFG)::fcfg_t                                   fcfg_o,
    output sl_tcfg_t                                                tcfg_shadow_o,
    output logic                  [              2:0]               commit_req_o,
    output logic                  [CFG.num_links-1:0]               lane_enable_o,
    output logic                  [CFG.num_links-1:0]               lane_realign_o,
    output wreq_t                                                   wreq_o,
    output logic                                                    mismatch_o
);

  localparam int unsigned Lanes = CFG.num_links;
  localparam int unsigned Pairs = CFG.num_tiles * CFG.num_filters;
  localparam int unsigned Latents = CFG.num_latent;

  // REGISTER ADDRESSES
  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrVersion = 16'h0001;
  localparam logic [15:0] AddrControl = 16'h0002;
  localparam logic [15:0] AddrStatus = 16'h0003;
  localparam logic [15:0] AddrCommitState = 16'h0004;
  localparam logic [15:0] AddrError = 16'h0005;
  localparam logic [15:0] AddrLatency = 16'h0010;
  localparam logic [15:0] AddrAlign = 16'h0011;
  localparam logic [15:0] AddrOrbitLen = 16'h0012;
  localparam logic [15:0] AddrNormScale = 16'h0014;
  localparam logic [15:0] AddrConvShift = 16'h0015;
  localparam logic [15:0] AddrDenseShift = 16'h0016;
  localparam logic [15:0] AddrThreshold = 16'h0018;
  localparam logic [15:0] AddrConvBias = 16'h0020;
  localparam logic [15:0] AddrDenseBias = 16'h0050;
  localparam logic [15:0] AddrLatentRef = 16'h0070;
  localparam logic [15:0] AddrLaneEnable = 16'h0100;
  localparam logic [15:0] AddrLaneRealign = 16'h0102;
  localparam logic [15:0] AddrLaneState = 16'h0110;
  localparam logic [15:0] AddrLaneRotation = 16'h0120;
  localparam logic [15:0] AddrLaneCycle = 16'h0130;
  localparam logic [15:0] AddrBx = 16'h0140;
  localparam logic [15:0] AddrOrbit = 16'h0142;
  localparam logic [15:0] AddrActiveLatency = 16'h0148;
  localparam logic [15:0] AddrActiveAlign = 16'h0149;
  localparam logic [15:0] AddrActiveOrbitLen = 16'h014A;
  localparam logic [15:0] AddrWindow = 16'h0200;
  localparam logic [15:0] AddrWcmd = 16'h020A;
  localparam logic [15:0] AddrWstatus = 16'h020B;
  localparam logic [15:0] AddrCounter = 16'h0300;

  localparam logic [15:0] AddrLatentRefLast = AddrLatentRef + 16'(2 * Latents - 1);
  localparam logic [15:0] AddrCounterLast = AddrCounter + 16'(2 * NumEvents - 1);

  localparam logic [7:0] PageGlobal = 8'h00;
  localparam logic [7:0] PageLink = 8'h01;
  localparam logic [7:0] PageWindow = 8'h02;
  localparam logic [7:0] PageCounter = 8'h03;

  // REGISTER VALUES
  localparam logic [7:0] IdValue = 8'h53;
  localparam logic [7:0] VersionValue = 8'h01;

  localparam int unsigned CtrlCommit = 0;
  localparam int unsigned CtrlClearCounters = 1;
  localparam int unsigned CtrlClearErrors = 2;

  localparam int unsigned ErrShadowRefused = 0;
  localparam int unsigned ErrCommitBusy = 1;
  localparam int unsigned ErrCommitLatency = 2;
  localparam int unsigned ErrCommitOrbit = 3;
  localparam int unsigned ErrCommitSram = 4;
  localparam int unsigned ErrActiveWrite = 5;
  localparam int unsigned ErrLoadFail = 6;
  localparam int unsigned ErrUnmapped = 7;

  localparam int unsigned MinLatency = 8;
  localparam int unsigned MaxLatency = 16;
  localparam int unsigned MinAlign = 1;

  typedef enum logic [2:0] {
    KindUnmapped,
    KindRo,
    KindWo,
    KindRw,
    KindShadow,
    KindWindow
  } kind_e;

  // The frame configuration is declared here rather than as the port type,
  // because Verilator 5.052 stops with an internal error on a parameter
  // (ShadowReset) that holds a class type. The output copies it field by field.
  typedef struct packed {
    logic [ShiftW-1:0]               norm_scale;
    logic [ShiftW-1:0]               conv_shift;
    logic [ShiftW-1:0]               dense_shift;
    logic [Pairs-1:0][BiasW-1:0]     conv_bias;
    logic [Latents-1:0][BiasW-1:0]   dense_bias;
    logic [Latents-1:0][LatentW-1:0] latent_ref;
    logic [ThreshW-1:0]              threshold;
  } frame_shadow_t;

  typedef struct packed {
    sl_tcfg_t tcfg;
    frame_shadow_t fcfg;
  } shadow_t;

  localparam shadow_t ShadowReset = '{
      tcfg: '{latency: LatencyW'(16), align: AlignW'(8), orbit_len: BxW'(3564)},
      fcfg: '{
          norm_scale: ShiftW'(8),
          conv_shift: '0,
          dense_shift: '0,
          conv_bias: '0,
          dense_bias: '0,
          latent_ref: '0,
          threshold: '1
      }
  };

  typedef struct packed {
    logic [Lanes-1:0] lane_enable;
    logic [Lanes-1:0] lane_realign;
  } ctrl_t;

  localparam ctrl_t CtrlReset = '{lane_enable: '1, lane_realign: '0};

  // Upper bytes held by a read of the lowest byte
  typedef struct packed {
    logic [BxW-1:8] bx;
    logic [OrbitW-1:8] orbit;
    logic [BxW-1:8] orbit_len;
    logic [NumEvents-1:0][CounterW-1:8] count;
  } capture_t;

  function automatic kind_e decode(input logic [15:0] addr);
    if (addr inside {AddrId, AddrVersion, [AddrStatus : AddrError]}) begin
      return KindRo;
    end
    if (addr inside {AddrControl, AddrLaneRealign, AddrLaneRealign + 16'd1}) begin
      return KindWo;
    end
    if (addr inside {[AddrLatency : AddrDenseShift], AddrThreshold, AddrThreshold + 16'd1,
                     [AddrConvBias : AddrLatentRefLast]}) begin
      return KindShadow;
    end
    if (addr inside {AddrLaneEnable, AddrLaneEnable + 16'd1}) begin
      return KindRw;
    end
    if (addr inside {[AddrLaneState : AddrLaneState + 16'(Lanes - 1)],
                     [AddrLaneRotation : AddrLaneRotation + 16'(Lanes - 1)],
                     [AddrLaneCycle : AddrLaneCycle + 16'(Lanes - 1)],
                     [AddrBx : AddrOrbit + 16'd2],
                     [AddrActiveLatency : AddrActiveOrbitLen + 16'd1],
                     AddrWstatus,
                     [AddrCounter : AddrCounterLast]}) begin
      return KindRo;
    end
    if (addr inside {[AddrWindow : AddrWcmd]}) begin
      return KindWindow;
    end
    return KindUnmapped;
  endfunction

  shadow_t shadow_q;
  shadow_t shadow_d;
  ctrl_t ctrl_q;
  ctrl_t ctrl_d;
  capture_t capture_q;
  capture_t capture_d;
  logic [2:0] commit_copies;
  logic [7:0] error;
  logic [4:0] tmr_mismatch;
  logic window_mismatch;

  logic pending;
  sl_tcfg_t active;
  logic active_bank;
  logic init_done;

  kind_e kind;
  logic rd;
  logic wr;
  logic wr_unmapped;
  logic rd_unmapped;
  logic wr_refused;
  logic wr_ok;
  logic control_we;
  logic commit_we;
  logic latency_bad;
  logic orbit_bad;
  logic commit_ok;
  logic [7:0] error_set;

  logic [WordW-1:0] window_data;
  logic [SramAw-1:0] window_addr;
  logic [7:0] window_status;
  logic window_busy;
  logic active_write;

  logic [7:0] offset;
  logic [7:0] global_rdata;
  logic [7:0] link_rdata;
  logic [7:0] view_window[16];
  logic [7:0] view_counter[64];
  logic [7:0] rdata;

  // VOTED INPUTS
  /* verilator lint_off PINCONNECTEMPTY */
  // Input copies are checked by the unit that drives them.
  sl_voter #(
      .WIDTH(1)
  ) u_pending_vote (
      .in_i      (pending_i),
      .out_o     (pending),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  // Input copies are checked by the unit that drives them.
  sl_voter #(
      .WIDTH($bits(sl_tcfg_t))
  ) u_active_vote (
      .in_i      (tcfg_i),
      .out_o     (active),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  /* verilator lint_off PINCONNECTEMPTY */
  // Input copies are checked by the unit that drives them.
  sl_voter #(
      .WIDTH(2)
  ) u_store_vote (
      .in_i({
        {store_sts_i.active_bank[2], store_sts_i.init_done[2]},
        {store_sts_i.active_bank[1], store_sts_i.init_done[1]},
        {store_sts_i.active_bank[0], store_sts_i.init_done[0]}
      }),
      .out_o({active_bank, init_done}),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ACCESS DECODE
  assign kind = decode(req_i.addr);
  assign rd = req_i.valid && !req_i.write;
  assign wr = req_i.valid && req_i.write;
  assign rd_unmapped = rd && kind == KindUnmapped;
  assign wr_unmapped = wr && kind inside {KindUnmapped, KindRo};
  assign wr_refused = wr && kind inside {KindShadow, KindWindow} && pending;
  assign wr_ok = wr && !wr_unmapped && !wr_refused;
  assign control_we = wr && req_i.addr == AddrControl;

  // COMMIT VALIDATION
  // ALIGN is four bits wide, so its upper limit of 15 holds by construction.
  assign latency_bad = shadow_q.tcfg.latency < LatencyW'(MinLatency)
      || shadow_q.tcfg.latency > LatencyW'(MaxLatency)
      || shadow_q.tcfg.align < AlignW'(MinAlign)
      || 32'(shadow_q.tcfg.align) + CFG.pipe_depth > 32'(shadow_q.tcfg.latency);
  assign orbit_bad = 32'(shadow_q.tcfg.orbit_len) < CFG.min_orbit;
  assign commit_we = control_we && req_i.wdata[CtrlCommit];
  assign commit_ok = commit_we && !pending && !latency_bad && !orbit_bad;
  assign clear_counters_o = control_we && req_i.wdata[CtrlClearCounters];

  // SHADOW REGISTERS
  always_comb begin
    shadow_d = shadow_q;
    if (wr_ok && kind == KindShadow) begin
      case (req_i.addr)
        AddrLatency: shadow_d.tcfg.latency = req_i.wdata[LatencyW-1:0];
        AddrAlign: shadow_d.tcfg.align = req_i.wdata[AlignW-1:0];
        AddrOrbitLen: shadow_d.tcfg.orbit_len[7:0] = req_i.wdata;
        AddrOrbitLen + 16'd1: shadow_d.tcfg.orbit_len[BxW-1:8] = req_i.wdata[BxW-9:0];
        AddrNormScale: shadow_d.fcfg.norm_scale = req_i.wdata[ShiftW-1:0];
        AddrConvShift: shadow_d.fcfg.conv_shift = req_i.wdata[ShiftW-1:0];
        AddrDenseShift: shadow_d.fcfg.dense_shift = req_i.wdata[ShiftW-1:0];
        AddrThreshold: shadow_d.fcfg.threshold[7:0] = req_i.wdata;
        AddrThreshold + 16'd1: shadow_d.fcfg.threshold[ThreshW-1:8] = req_i.wdata;
        default: ;
      endcase
      for (int i = 0; i < Pairs; i++) begin
        if (req_i.addr == AddrConvBias + 16'(2 * i)) begin
          shadow_d.fcfg.conv_bias[i][7:0] = req_i.wdata;
        end
        if (req_i.addr == AddrConvBias + 16'(2 * i + 1)) begin
          shadow_d.fcfg.conv_bias[i][BiasW-1:8] = req_i.wdata;
        end
      end
      for (int g = 0; g < Latents; g++) begin
        if (req_i.addr == AddrDenseBias + 16'(2 * g)) begin
          shadow_d.fcfg.dense_bias[g][7:0] = req_i.wdata;
        end
        if (req_i.addr == AddrDenseBias + 16'(2 * g + 1)) begin
          shadow_d.fcfg.dense_bias[g][BiasW-1:8] = req_i.wdata;
        end
        if (req_i.addr == AddrLatentRef + 16'(2 * g)) begin
          shadow_d.fcfg.latent_ref[g][7:0] = req_i.wdata;
        end
        if (req_i.addr == AddrLatentRef + 16'(2 * g + 1)) begin
          shadow_d.fcfg.latent_ref[g][LatentW-1:8] = req_i.wdata[LatentW-9:0];
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      ($bits(shadow_t)),
      .RESET_VALUE(ShadowReset)
  ) u_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{shadow_d}}),
      .q_o       (shadow_q),
      .copies_o  (),
      .mismatch_o(tmr_mismatch[0])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // LANE CONTROL AND ERRORS
  always_comb begin
    error_set = '0;
    error_set[ErrShadowRefused] = wr_refused;
    error_set[ErrCommitBusy] = commit_we && pending;
    error_set[ErrCommitLatency] = commit_we && latency_bad;
    error_set[ErrCommitOrbit] = commit_we && orbit_bad;
    error_set[ErrCommitSram] = commit_err_i[0];
    error_set[ErrActiveWrite] = active_write;
    error_set[ErrLoadFail] = commit_err_i[1];
    error_set[ErrUnmapped] = wr_unmapped || rd_unmapped;
  end

  always_comb begin
    ctrl_d = ctrl_q;
    ctrl_d.lane_realign = '0;
    if (wr_ok) begin
      case (req_i.addr)
        AddrLaneEnable: ctrl_d.lane_enable[7:0] = req_i.wdata;
        AddrLaneEnable + 16'd1: ctrl_d.lane_enable[Lanes-1:8] = req_i.wdata[Lanes-9:0];
        AddrLaneRealign: ctrl_d.lane_realign[7:0] = req_i.wdata;
        AddrLaneRealign + 16'd1: ctrl_d.lane_realign[Lanes-1:8] = req_i.wdata[Lanes-9:0];
        default: ;
      endcase
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      ($bits(ctrl_t)),
      .RESET_VALUE(CtrlReset)
  ) u_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{ctrl_d}}),
      .q_o       (ctrl_q),
      .copies_o  (),
      .mismatch_o(tmr_mismatch[1])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  sl_error_reg #(
      .WIDTH(8)
  ) u_error (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .set_i     (error_set),
      .clear_i   (control_we && req_i.wdata[CtrlClearErrors]),
      .error_o   (error),
      .mismatch_o(tmr_mismatch[4])
  );

  // COMMIT REQUEST
  /* verilator lint_off PINCONNECTEMPTY */
  // Each copy drives its own request line, so the voted value is not needed.
  sl_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_commit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{commit_ok}}),
      .q_o       (),
      .copies_o  (commit_copies),
      .mismatch_o(tmr_mismatch[2])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CAPTURE FOR ATOMIC READS
  always_comb begin
    capture_d = capture_q;
    if (rd) begin
      if (req_i.addr == AddrBx) begin
        capture_d.bx = bx_i[BxW-1:8];
      end
      if (req_i.addr == AddrOrbit) begin
        capture_d.orbit = orbit_i[OrbitW-1:8];
      end
      if (req_i.addr == AddrActiveOrbitLen) begin
        capture_d.orbit_len = active.orbit_len[BxW-1:8];
      end
      for (int i = 0; i < NumEvents; i++) begin
        if (req_i.addr == AddrCounter + 16'(2 * i)) begin
          capture_d.count[i] = count_i[i][CounterW-1:8];
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      ($bits(capture_t)),
      .RESET_VALUE('0)
  ) u_capture (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{capture_d}}),
      .q_o       (capture_q),
      .copies_o  (),
      .mismatch_o(tmr_mismatch[3])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // WEIGHT WINDOW
  sl_weight_window #(
      .wreq_t(wreq_t),
      .wrsp_t(wrsp_t)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .we_i          (wr_ok && kind == KindWindow),
      .offset_i      (req_i.addr[3:0]),
      .wdata_i       (req_i.wdata),
      .data_o        (window_data),
      .addr_o        (window_addr),
      .status_o      (window_status),
      .busy_o        (window_busy),
      .active_write_o(active_write),
      .wreq_o        (wreq_o),
      .wrsp_i        (wrsp_i),
      .mismatch_o    (window_mismatch)
  );

  // READ VIEWS
  // The global and link pages are decoded from the offset instead of through
  // 256-entry arrays, which Verilator rebuilds whenever an input changes.
  assign offset = req_i.addr[7:0];

  always_comb begin
    global_rdata = '0;
    case (offset)
      AddrId[7:0]: global_rdata = IdValue;
      AddrVersion[7:0]: global_rdata = VersionValue;
      AddrStatus[7:0]: begin
        global_rdata = {2'b00, init_done, set_id_i, active_bank, running_i, loaded_i, pending};
      end
      AddrCommitState[7:0]: global_rdata = 8'(commit_i);
      AddrError[7:0]: global_rdata = error;
      AddrLatency[7:0]: global_rdata = 8'(shadow_q.tcfg.latency);
      AddrAlign[7:0]: global_rdata = 8'(shadow_q.tcfg.align);
      AddrOrbitLen[7:0]: global_rdata = shadow_q.tcfg.orbit_len[7:0];
      AddrOrbitLen[7:0] + 8'd1: global_rdata = 8'(shadow_q.tcfg.orbit_len[BxW-1:8]);
      AddrNormScale[7:0]: global_rdata = 8'(shadow_q.fcfg.norm_scale);
      AddrConvShift[7:0]: global_rdata = 8'(shadow_q.fcfg.conv_shift);
      AddrDenseShift[7:0]: global_rdata = 8'(shadow_q.fcfg.dense_shift);
      AddrThreshold[7:0]: global_rdata = shadow_q.fcfg.threshold[7:0];
      AddrThreshold[7:0] + 8'd1: global_rdata = shadow_q.fcfg.threshold[ThreshW-1:8];
      default: ;
    endcase
    for (int i = 0; i < Pairs; i++) begin
      if (offset == AddrConvBias[7:0] + 8'(2 * i)) begin
        global_rdata = shadow_q.fcfg.conv_bias[i][7:0];
      end
      if (offset == AddrConvBias[7:0] + 8'(2 * i + 1)) begin
        global_rdata = shadow_q.fcfg.conv_bias[i][BiasW-1:8];
      end
    end
    for (int g = 0; g < Latents; g++) begin
      if (offset == AddrDenseBias[7:0] + 8'(2 * g)) begin
        global_rdata = shadow_q.fcfg.dense_bias[g][7:0];
      end
      if (offset == AddrDenseBias[7:0] + 8'(2 * g + 1)) begin
        global_rdata = shadow_q.fcfg.dense_bias[g][BiasW-1:8];
      end
      if (offset == AddrLatentRef[7:0] + 8'(2 * g)) begin
        global_rdata = shadow_q.fcfg.latent_ref[g][7:0];
      end
      if (offset == AddrLatentRef[7:0] + 8'(2 * g + 1)) begin
        global_rdata = 8'(shadow_q.fcfg.latent_ref[g][LatentW-1:8]);
      end
    end
  end

  always_comb begin
    link_rdata = '0;
    case (offset)
      AddrLaneEnable[7:0]: link_rdata = ctrl_q.lane_enable[7:0];
      AddrLaneEnable[7:0] + 8'd1: link_rdata = 8'(ctrl_q.lane_enable[Lanes-1:8]);
      AddrBx[7:0]: link_rdata = bx_i[7:0];
      AddrBx[7:0] + 8'd1: link_rdata = 8'(capture_q.bx);
      AddrOrbit[7:0]: link_rdata = orbit_i[7:0];
      AddrOrbit[7:0] + 8'd1: link_rdata = capture_q.orbit[15:8];
      AddrOrbit[7:0] + 8'd2: link_rdata = capture_q.orbit[OrbitW-1:16];
      AddrActiveLatency[7:0]: link_rdata = 8'(active.latency);
      AddrActiveAlign[7:0]: link_rdata = 8'(active.align);
      AddrActiveOrbitLen[7:0]: link_rdata = active.orbit_len[7:0];
      AddrActiveOrbitLen[7:0] + 8'd1: link_rdata = 8'(capture_q.orbit_len);
      default: ;
    endcase
    for (int l = 0; l < Lanes; l++) begin
      if (offset == AddrLaneState[7:0] + 8'(l)) begin
        link_rdata = {
          lane_status_i[l].delay, 2'b00, lane_status_i[l].refused, lane_status_i[l].locked
        };
      end
      if (offset == AddrLaneRotation[7:0] + 8'(l)) begin
        link_rdata = 8'(lane_status_i[l].rotation);
      end
      if (offset == AddrLaneCycle[7:0] + 8'(l)) begin
        link_rdata = 8'(lane_status_i[l].strobe_cycle);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < WordW / 8; b++) begin
      view_window[b] = window_data[8*b+:8];
    end
    view_window[WordW/8] = window_addr[7:0];
    view_window[WordW/8+1] = 8'(window_addr[SramAw-1:8]);
    view_window[AddrWcmd[3:0]] = '0;
    view_window[AddrWstatus[3:0]] = window_status;
    view_window[12] = '0;
    view_window[13] = '0;
    view_window[14] = '0;
    view_window[15] = '0;
  end

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      view_counter[2*i]   = '0;
      view_counter[2*i+1] = '0;
    end
    for (int i = 0; i < NumEvents; i++) begin
      view_counter[2*i]   = count_i[i][7:0];
      view_counter[2*i+1] = capture_q.count[i];
    end
  end

  // READ DATA
  always_comb begin
    unique case (req_i.addr[15:8])
      PageGlobal: rdata = global_rdata;
      PageLink: rdata = link_rdata;
      PageWindow: rdata = view_window[req_i.addr[3:0]];
      PageCounter: rdata = view_counter[req_i.addr[5:0]];
      default: rdata = '0;
    endcase
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.rdata = rd && kind != KindUnmapped ? rdata : '0;
    rsp_o.err   = rd_unmapped || wr_unmapped || wr_refused || (wr && kind == KindWindow && window_busy);
  end

  // OUTPUTS
  always_comb begin
    fcfg_o.norm_scale  = shadow_q.fcfg.norm_scale;
    fcfg_o.conv_shift  = shadow_q.fcfg.conv_shift;
    fcfg_o.dense_shift = shadow_q.fcfg.dense_shift;
    fcfg_o.conv_bias   = shadow_q.fcfg.conv_bias;
    fcfg_o.dense_bias  = shadow_q.fcfg.dense_bias;
    fcfg_o.latent_ref  = shadow_q.fcfg.latent_ref;
    fcfg_o.threshold   = shadow_q.fcfg.threshold;
  end

  assign tcfg_shadow_o = shadow_q.tcfg;
  assign commit_req_o = commit_copies;
  assign lane_enable_o = ctrl_q.lane_enable;
  assign lane_realign_o = ctrl_q.lane_realign;
  assign mismatch_o = |tmr_mismatch || window_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Lanes > 8 && Lanes <= 16)
    else $error("sl_regfile: LANE_ENABLE and LANE_REALIGN hold 9 to 16 lanes");
  end

  a_commit_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    commit_req_o != '0 |=> commit_req_o == '0);
  a_commit_valid :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    commit_ok |-> !pending && shadow_q.tcfg.latency >= LatencyW'(MinLatency));
  a_realign_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    lane_realign_o != '0 |=> lane_realign_o == '0);
  a_refused_unchanged :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) wr_refused |=> $stable(
      shadow_q
  ) && $stable(
      window_addr
  ));
`endif

endmodule
