// Shoreline-PX pixel hit buffer and trigger matcher, from the column drains to the output links.
module sl_px_top
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG
) (
    input  logic                                    clk,
    /* verilator lint_off SYNCASYNCNET */
    // The reset is also the disable condition of the assertions.
    input  logic                                    rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                    bx_marker,
    input  logic [                  7:0]            fcmd,
    output logic [              TsW-1:0]            ts,
    input  logic [   CFG.num_groups-1:0]            hit_valid,
    input  logic [   CFG.num_groups-1:0][ HitW-1:0] hit_data,
    output logic [   CFG.num_groups-1:0]            hit_ready,
    output logic [CFG.num_out_links-1:0][WordW-1:0] out_data,
    output logic                                    out_strobe,
    output logic                                    busy,
    input  logic                                    scl_i,
    input  logic                                    sda_i,
    output logic                                    sda_oe,
    input  logic [                  2:0]            i2c_addr
);

  localparam int unsigned RetireW = 2;  // trailers of 0 to 2 entries per strobe

  // RESETS
  // The synchronized resets are also the disable condition of the assertions.
  /* verilator lint_off SYNCASYNCNET */
  logic [2:0] rst_sync_n;
  logic rst_vote_n;  // majority of rst_sync_n, for flops kept in one copy
  /* verilator lint_on SYNCASYNCNET */

  sl_rst_gen u_rst_gen (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_no     (rst_sync_n),
      .rst_vote_no(rst_vote_n)
  );

  // INTER-UNIT SIGNALS
  sl_px_tick_t [2:0] tick;
  sl_px_rcfg_t [2:0] rcfg;
  sl_px_rcfg_t rcfg_shadow;
  sl_px_cmd_t [2:0] cmd;
  sl_px_trig_t [2:0] trig;
  sl_px_close_t [2:0] close;
  logic [BxW-1:0] close_bx;
  sl_px_counts_t counts;
  logic [2:0][NumGroups-1:0][PtrW-1:0] free;
  sl_px_mem_wr_t [NumGroups-1:0] mem_wr;
  sl_px_mem_rd_req_t mem_rd_req;
  sl_px_mem_rd_rsp_t mem_rd_rsp;
  sl_px_row_req_t row_req;
  sl_px_row_rsp_t row_rsp;
  sl_px_event_t head;
  logic [2:0] head_valid;
  logic [2:0] pop;
  logic [2:0][RetireW-1:0] retire;

  // STATUS FOR SLOW CONTROL
  logic running;
  logic [BxW-1:0] bx;
  logic [OrbitW-1:0] orbit;
  logic [EventW-1:0] event_count;
  logic cfg_refused;
  logic [LevelW-1:0] queue_level;
  logic [CounterW-1:0] discard_hits;
  logic [CounterW-1:0] discard_entries;
  logic skip_lost;
  logic lost_count;

  // COUNTER EVENTS
  sl_px_evt_t evt_timing;
  sl_px_evt_t evt_hit_in;
  sl_px_evt_t evt_hit_mem;
  sl_px_evt_t evt_table;
  sl_px_evt_t evt_trigger;
  sl_px_evt_t evt_readout;
  sl_px_evt_t evt_slow;
  sl_px_evt_t evt_all;

  assign evt_all = evt_timing | evt_hit_in | evt_hit_mem | evt_table | evt_trigger |
      evt_readout | evt_slow;

  // TIMING
  sl_px_timing #(
      .CFG(CFG)
  ) u_timing (
      .clk_i        (clk),
      .rst_ni       (rst_sync_n),
      .rst_vote_ni  (rst_vote_n),
      .bx_marker_i  (bx_marker),
      .fcmd_i       (fcmd),
      .rcfg_shadow_i(rcfg_shadow),
      .tick_o       (tick),
      .rcfg_o       (rcfg),
      .cmd_o        (cmd),
      .trig_o       (trig),
      .close_o      (close),
      .close_bx_o   (close_bx),
      .ts_o         (ts),
      .running_o    (running),
      .bx_o         (bx),
      .orbit_o      (orbit),
      .event_count_o(event_count),
      .cfg_refused_o(cfg_refused),
      .evt_o        (evt_timing)
  );

  // HIT INPUT LANES
  sl_px_hit_in #(
      .CFG(CFG)
  ) u_hit_in (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .rst_vote_ni(rst_vote_n),
      .tick_i     (tick),
      .rcfg_i     (rcfg),
      .cmd_i      (cmd),
      .close_i    (close),
      .free_i     (free),
      .hit_valid_i(hit_valid),
      .hit_data_i (hit_data),
      .hit_ready_o(hit_ready),
      .counts_o   (counts),
      .mem_wr_o   (mem_wr),
      .discard_o  (discard_hits),
      .evt_o      (evt_hit_in)
  );

  // HIT MEMORY
  sl_px_hit_mem #(
      .CFG(CFG)
  ) u_hit_mem (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .rst_vote_ni (rst_vote_n),
      .tick_i      (tick),
      .mem_wr_i    (mem_wr),
      .mem_rd_req_i(mem_rd_req),
      .mem_rd_rsp_o(mem_rd_rsp),
      .evt_o       (evt_hit_mem)
  );

  // BX TABLE
  sl_px_bx_table #(
      .CFG(CFG)
  ) u_bx_table (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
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
      .evt_o       (evt_table)
  );

  // TRIGGER CAPTURE AND QUEUE
  sl_px_trigger #(
      .CFG(CFG)
  ) u_trigger (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .rst_vote_ni (rst_vote_n),
      .tick_i      (tick),
      .rcfg_i      (rcfg),
      .cmd_i       (cmd),
      .trig_i      (trig),
      .row_req_o   (row_req),
      .row_rsp_i   (row_rsp),
      .free_o      (free),
      .head_o      (head),
      .head_valid_o(head_valid),
      .pop_i       (pop),
      .retire_i    (retire),
      .busy_o      (busy),
      .level_o     (queue_level),
      .discard_o   (discard_entries),
      .skip_lost_o (skip_lost),
      .evt_o       (evt_trigger)
  );

  // READOUT
  sl_px_readout #(
      .CFG(CFG)
  ) u_readout (
      .clk_i       (clk),
      .rst_ni      (rst_sync_n),
      .rst_vote_ni (rst_vote_n),
      .tick_i      (tick),
      .rcfg_i      (rcfg),
      .cmd_i       (cmd),
      .head_i      (head),
      .head_valid_i(head_valid),
      .pop_o       (pop),
      .retire_o    (retire),
      .mem_rd_req_o(mem_rd_req),
      .mem_rd_rsp_i(mem_rd_rsp),
      .out_data_o  (out_data),
      .out_strobe_o(out_strobe),
      .evt_o       (evt_readout)
  );

  // SLOW CONTROL
  sl_px_slow_ctrl #(
      .CFG(CFG)
  ) u_slow_ctrl (
      .clk_i            (clk),
      .rst_ni           (rst_sync_n),
      .rst_vote_ni      (rst_vote_n),
      .scl_i            (scl_i),
      .sda_i            (sda_i),
      .i2c_addr_i       (i2c_addr),
      .evt_i            (evt_all),
      .discard_hits_i   (discard_hits),
      .discard_entries_i(discard_entries),
      .running_i        (running),
      .busy_i           (busy),
      .queue_level_i    (queue_level),
      .bx_i             (bx),
      .orbit_i          (orbit),
      .event_count_i    (event_count),
      .rcfg_i           (rcfg),
      .cfg_refused_i    (cfg_refused),
      .skip_lost_i      (skip_lost),
      .lost_count_i     (lost_count),
      .sda_oe_o         (sda_oe),
      .rcfg_shadow_o    (rcfg_shadow),
      .evt_o            (evt_slow)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // The interface types of the package are sized from SL_PX_CFG.
  initial begin
    assert (CFG.num_groups == NumGroups && CFG.num_out_links == NumOutLinks &&
            CFG.ts_w == TsW && CFG.mem_words == 2 ** MemAw)
    else $error("sl_px_top: CFG differs from the configuration the package types are sized for");
  end

  a_strobe_period :
  assert property (@(posedge clk) disable iff (rst_sync_n != 3'b111)
    out_strobe |-> ##1 !out_strobe [* 7] ##1 out_strobe);
  a_strobe_running :
  assert property (@(posedge clk) disable iff (rst_sync_n != 3'b111) out_strobe |-> running);
  a_ready_running :
  assert property (@(posedge clk) disable iff (rst_sync_n != 3'b111) hit_ready != '0 |-> running);
  a_ports_known :
  assert property (@(posedge clk) disable iff (rst_sync_n != 3'b111) !$isunknown(
      {out_strobe, busy, ts, hit_ready, sda_oe}
  ));
`endif

endmodule
