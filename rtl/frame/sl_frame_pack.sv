// Frame assembly, anomaly flag and CRC of the frame written to the delay line.
module sl_frame_pack
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                                        clk_i,
    input  sl_ctx_t                                     ctx_i,
    input  logic      [CFG.num_latent-1:0][LatentW-1:0] latent_i,
    input  logic      [           L1W-1:0]              l1_i,
    input  logic      [       ThreshW-1:0]              threshold_i,
    output sl_frame_t                                   frame_o
);

  localparam logic [FrameW-1:0] AnomalyOnly = FrameW'(1) << FrameAnomalyBit;

  sl_slot_e slot;
  logic empty;
  logic [StatusW-1:0] status;
  sl_frame_t body;
  logic [CrcW-1:0] body_crc;
  logic [CrcW-1:0] anomaly_crc;
  logic [CrcW-1:0] body_crc_q;
  logic anomaly_q;
  logic [CrcW-1:0] crc_q;

  // STATUS
  assign slot  = sl_slot_e'(ctx_i.slot);
  assign empty = slot == SlotUnloaded || slot == SlotReload || ctx_i.sync;

  always_comb begin
    status = '0;
    status[StOrbitErr] = ctx_i.orbit_err;
    if (empty) begin
      status[StEmpty] = 1'b1;
      status[StNotLoaded] = slot == SlotUnloaded;
      status[StReload] = slot == SlotReload;
      status[StSync] = ctx_i.sync;
    end else begin
      status[StLaneDown] = ctx_i.lane_down;
      status[StLaneErr] = ctx_i.lane_err;
      status[StZeroSum] = ctx_i.zero_sum;
      status[StSaturated] = ctx_i.saturated;
      status[StWeightErr] = ctx_i.weight_err;
      status[StSetId] = slot == SlotSet1;
    end
  end

  // BODY
  always_comb begin
    body = '0;
    body.tag = ctx_i.tag;
    body.status = status;
    if (!empty) begin
      for (int unsigned g = 0; g < CFG.num_latent; g++) begin
        body.latent[CFG.num_latent-1-g] = latent_i[g];
      end
      body.energy = ctx_i.energy;
    end
  end

  // BODY CRC
  sl_crc8 #(
      .DATA_W(FrameW - CrcW),
      .POLY  (CrcPoly)
  ) u_body_crc (
      .data_i(body[FrameW-1:CrcW]),
      .crc_o (body_crc)
  );

  always_ff @(posedge clk_i) begin
    body_crc_q <= body_crc;
  end

  // THRESHOLD
  always_ff @(posedge clk_i) begin
    anomaly_q <= !empty && ThreshW'(l1_i) > threshold_i;
  end

  // ANOMALY CRC FIX-UP
  // The CRC is linear, so a set anomaly bit adds a constant to the body CRC.
  sl_crc8 #(
      .DATA_W(FrameW - CrcW),
      .POLY  (CrcPoly)
  ) u_anomaly_crc (
      .data_i(AnomalyOnly[FrameW-1:CrcW]),
      .crc_o (anomaly_crc)
  );

  always_ff @(posedge clk_i) begin
    crc_q <= anomaly_q ? body_crc_q ^ anomaly_crc : body_crc_q;
  end

  // FRAME
  always_comb begin
    frame_o = body;
    frame_o.anomaly = anomaly_q;
    frame_o.crc = crc_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam logic [StatusW-1:0] DataOnly = StatusW'((1 << StLaneDown) | (1 << StLaneErr) |
      (1 << StZeroSum) | (1 << StSaturated) | (1 << StWeightErr) | (1 << StSetId));

  a_empty_no_anomaly :
  assert property (@(posedge clk_i) $stable(ctx_i) && empty |-> !frame_o.anomaly);
  a_empty_no_data :
  assert property (@(posedge clk_i)
    frame_o.status[StEmpty] |-> frame_o.latent == '0 && frame_o.energy == '0);
  a_status_kind :
  assert property (@(posedge clk_i) frame_o.status[StEmpty] |-> (frame_o.status & DataOnly) == '0);

  // Frame struct against the layout constants
  function automatic int unsigned lowest_one(input logic [FrameW-1:0] value);
    for (int unsigned i = 0; i < FrameW; i++) begin
      if (value[i]) return i;
    end
    return FrameW;
  endfunction

  function automatic int unsigned highest_one(input logic [FrameW-1:0] value);
    for (int unsigned i = 0; i < FrameW; i++) begin
      if (value[FrameW-1-i]) return FrameW - 1 - i;
    end
    return FrameW;
  endfunction

  localparam sl_frame_t TagField = '{tag: '1, default: '0};
  localparam sl_frame_t StatusField = '{status: '1, default: '0};
  localparam sl_frame_t AnomalyField = '{anomaly: 1'b1, default: '0};
  localparam sl_frame_t LatentField = '{latent: '1, default: '0};
  localparam sl_frame_t EnergyField = '{energy: '1, default: '0};
  localparam sl_frame_t CrcField = '{crc: '1, default: '0};

  localparam int unsigned TagLsb = lowest_one(TagField);
  localparam int unsigned StatusLsb = lowest_one(StatusField);
  localparam int unsigned AnomalyBit = lowest_one(AnomalyField);
  localparam int unsigned LatentMsb = highest_one(LatentField);
  localparam int unsigned EnergyLsb = lowest_one(EnergyField);
  localparam int unsigned CrcLsb = lowest_one(CrcField);

  initial begin
    assert (TagLsb == FrameTagLsb && StatusLsb == FrameStatusLsb && AnomalyBit == FrameAnomalyBit
            && LatentMsb == FrameLatentMsb && EnergyLsb == FrameEnergyLsb && CrcLsb == FrameCrcLsb)
    else $error("sl_frame_pack: frame struct and layout constants disagree");
  end
`endif

endmodule
