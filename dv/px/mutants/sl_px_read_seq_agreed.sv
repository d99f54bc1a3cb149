// Readout sequencer with the three copies of every triplicated input driven alike.
module sl_px_read_seq_agreed
  import sl_px_pkg::*;
#(
    localparam int unsigned FillW = $clog2(SL_PX_CFG.out_fifo_depth + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  sl_px_tick_t                             tick_i,
    input  sl_px_rcfg_t                             rcfg_i,
    input  sl_px_cmd_t                              cmd_i,
    input  sl_px_event_t                            head_i,
    input  logic                                    head_valid_i,
    input  logic              [     FillW-1:0]      level_i,
    input  logic                                    rsp_double_i,
    output sl_px_mem_rd_req_t                       mem_rd_req_o,
    output logic              [           2:0]      pop_o,
    output logic              [           2:0][1:0] write_o,
    output logic                                    start_o,
    output logic                                    hit_o,
    output logic                                    due_o,
    output logic                                    trailer_o,
    output logic                                    mark_o,
    output logic                                    truncate_o,
    output logic              [SkipCountW-1:0]      index_o,
    output logic              [    GroupW-1:0]      req_group_o,
    output logic                                    mismatch_o
);

  sl_px_read_seq u_read_seq (
      .clk_i       (clk_i),
      .rst_ni      ({3{rst_ni}}),
      .tick_i      ({3{tick_i}}),
      .rcfg_i      ({3{rcfg_i}}),
      .cmd_i       ({3{cmd_i}}),
      .head_i      (head_i),
      .head_valid_i({3{head_valid_i}}),
      .level_i     (level_i),
      .rsp_double_i(rsp_double_i),
      .mem_rd_req_o(mem_rd_req_o),
      .pop_o       (pop_o),
      .write_o     (write_o),
      .start_o     (start_o),
      .hit_o       (hit_o),
      .due_o       (due_o),
      .trailer_o   (trailer_o),
      .mark_o      (mark_o),
      .truncate_o  (truncate_o),
      .index_o     (index_o),
      .req_group_o (req_group_o),
      .mismatch_o  (mismatch_o)
  );

endmodule
