// Hit memories of the eight groups with the slot-scheduled write and read ports.
module sl_px_hit_mem
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG,
    parameter type mem_wr_t = sl_px_mem_wr_t,
    parameter type mem_rd_req_t = sl_px_mem_rd_req_t,
    parameter type mem_rd_rsp_t = sl_px_mem_rd_rsp_t
) (
    input  logic                             clk_i,
    // The assertions are disabled on the same resets.
    /* verilator lint_off SYNCASYNCNET */
    input  logic        [               2:0] rst_ni,
    input  logic                             rst_vote_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sl_px_tick_t [               2:0] tick_i,
    input  mem_wr_t     [CFG.num_groups-1:0] mem_wr_i,
    input  mem_rd_req_t                      mem_rd_req_i,
    output mem_rd_rsp_t                      mem_rd_rsp_o,
    output sl_px_evt_t                       evt_o
);

  localparam int unsigned Groups = CFG.num_groups;
  localparam sl_px_evt_t OwnEvents = (sl_px_evt_t'(1) << EvMemSingle) |
      (sl_px_evt_t'(1) << EvMemDouble);

  logic [2:0][1:0] slot_copies;
  logic running;
  logic odd;  // cycle 1, 3, 5 or 7
  /* verilator lint_off UNUSEDSIGNAL */
  logic slot_mismatch;  // counted by the sender
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_slot;
  logic read_slot;
  logic read;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [Groups-1:0][MemWordW-1:0] rdata;  // bit 31 is stored as zero and never read
  /* verilator lint_on UNUSEDSIGNAL */
  logic read_q;
  logic [GroupW-1:0] read_group_q;
  logic read_bank_q;
  logic rsp_valid_q;
  logic [HitCodeW-1:0] rsp_code_q;
  sl_px_hit_t rsp_hit;
  logic rsp_single;
  logic rsp_double;
  sl_px_evt_t evt_d;
  sl_px_evt_t evt_q;

  // SLOTS
  for (genvar k = 0; k < 3; k++) begin : g_slot
    assign slot_copies[k] = {tick_i[k].running, tick_i[k].cyc[0]};
  end

  sl_voter #(
      .WIDTH(2)
  ) u_slot_vote (
      .in_i      (slot_copies),
      .out_o     ({running, odd}),
      .mismatch_o(slot_mismatch)
  );

  // Writes take the even cycles and reads the odd ones, so a port is never
  // asked for two accesses and a request outside its slot is ignored.
  assign write_slot = running && !odd;
  assign read_slot = running && odd;
  assign read = mem_rd_req_i.valid && read_slot;

  // MEMORIES
  for (genvar g = 0; g < Groups; g++) begin : g_group
    logic write;
    logic group_read;

    assign write = mem_wr_i[g].valid && write_slot;
    assign group_read = read && mem_rd_req_i.group == GroupW'(g);

    sl_px_hit_ram u_ram (
        .clk_i    (clk_i),
        .ce_i     (write || group_read),
        .we_i     (write),
        .addr_i   (write ? mem_wr_i[g].addr : mem_rd_req_i.addr),
        .wdata_i  (MemWordW'(mem_wr_i[g].code)),
        .rd_bank_i(read_bank_q),
        .rdata_o  (rdata[g])
    );
  end

  // READ PIPELINE
  // The word is registered encoded and corrected on the way out.
  always_ff @(posedge clk_i) begin
    if (read) begin
      read_group_q <= mem_rd_req_i.group;
      read_bank_q  <= mem_rd_req_i.addr[MemAw-1];
    end
    if (read_q) begin
      rsp_code_q <= rdata[read_group_q][HitCodeW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      read_q <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      read_q <= read;
      rsp_valid_q <= read_q;
    end
  end

  sl_secded_dec #(
      .DATA_W(HitW)
  ) u_dec (
      .code_i  (rsp_code_q),
      .data_o  (rsp_hit),
      .single_o(rsp_single),
      .double_o(rsp_double)
  );

  always_comb begin
    mem_rd_rsp_o = '0;
    mem_rd_rsp_o.valid = rsp_valid_q;
    mem_rd_rsp_o.hit = rsp_hit;
    mem_rd_rsp_o.single_err = rsp_valid_q && rsp_single;
    mem_rd_rsp_o.double_err = rsp_valid_q && rsp_double;
  end

  // EVENTS
  always_comb begin
    evt_d = '0;
    evt_d[EvMemSingle] = rsp_valid_q && rsp_single;
    evt_d[EvMemDouble] = rsp_valid_q && rsp_double;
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
  initial begin
    assert (MemReadLatency == 2 && Groups == NumGroups && CFG.mem_words == 2 ** MemAw)
    else $error("sl_px_hit_mem: the read pipeline has two stages");
  end

  a_evt_own_bits :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) (evt_o & ~OwnEvents) == '0);
  a_read_in_read_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    mem_rd_req_i.valid |-> read_slot);
  a_read_latency :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    read |-> ##MemReadLatency mem_rd_rsp_o.valid);
  a_rsp_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    mem_rd_rsp_o.valid |-> !$isunknown(
      mem_rd_rsp_o
  ));
  for (genvar g = 0; g < Groups; g++) begin : g_assert
    a_write_in_write_slot :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      mem_wr_i[g].valid |-> write_slot);
    a_write_known :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
      mem_wr_i[g].valid |-> !$isunknown(
        mem_wr_i[g]
    ));
  end
`endif

endmodule
