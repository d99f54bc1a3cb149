// Proof harness: weight-store port grants, repair timing and scrub write-back.
module sl_store_port_fv
  import sl_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                       [CycleW-1:0] cyc_i,
    input logic                                    run_i,
    input sl_types#(SL_CFG)::repair_t              repair_i,
    input logic                                    check_i,
    input logic                                    swap_i,
    input sl_wreq_t                                wreq_i
);

  localparam int unsigned SlotCycles = SL_CFG.slot_cycles;
  localparam int unsigned Groups = SL_CFG.wgroups;
  localparam int unsigned BankAw = SramAw - 1;
  localparam int unsigned CodeW = WordW + sl_ecc_bits(WordW);
  localparam int unsigned GrantDelay = 7;  // repair request to its grant
  localparam int unsigned GrantAhead = 3;  // grant to its word on the bus
  localparam int unsigned BusDelay = SlotCycles - 1;  // repair request to its word on the bus
  localparam int unsigned Requesters = 5;

  // Requester order in the grant vectors, highest priority first
  localparam int unsigned ReqRepair = 4;
  localparam int unsigned ReqEngine = 3;
  localparam int unsigned ReqWindow = 2;
  localparam int unsigned ReqWriteBack = 1;
  localparam int unsigned ReqScrub = 0;

  typedef struct packed {
    logic valid;
    logic [GroupW-1:0] group;
    logic [CycleW-1:0] mac;  // MAC cycle of the parity failure
  } repair_rec_t;

  // MAC cycle of a crossing cycle
  function automatic logic [CycleW-1:0] mac_of(input logic [CycleW-1:0] cyc);
    return (cyc >= CycMac0) ? cyc - CycMac0 : cyc + CycleW'(SlotCycles) - CycMac0;
  endfunction

  // Requester whose operation is on the SRAM port
  function automatic logic [Requesters-1:0] owner_of(input logic ce, input sl_store_op_e op);
    logic [Requesters-1:0] owner;
    owner = '0;
    if (ce) begin
      unique case (op)
        StoreOpRepair: owner[ReqRepair] = 1'b1;
        StoreOpInit, StoreOpLoad, StoreOpCheck, StoreOpCopyRead, StoreOpCopyWrite:
        owner[ReqEngine] = 1'b1;
        StoreOpWinRead, StoreOpWinWrite: owner[ReqWindow] = 1'b1;
        StoreOpScrubWrite: owner[ReqWriteBack] = 1'b1;
        StoreOpScrubRead: owner[ReqScrub] = 1'b1;
        default: owner = '1;
      endcase
    end
    return owner;
  endfunction

  sl_tick_t [2:0] tick;
  sl_store_cmd_t store_cmd;
  sl_types #(SL_CFG)::wbus_t wbus;
  sl_store_sts_t sts;
  sl_wrsp_t wrsp;
  logic active;
  logic sram_ready;  // repairs are served from the end of the SRAM initialization

  // STIMULUS
  for (genvar k = 0; k < 3; k++) begin : g_tick
    assign tick[k] = '{cyc: cyc_i, seq: '0, run: run_i};
  end

  assign store_cmd.check = {3{check_i}};
  assign store_cmd.swap  = {3{swap_i}};

  // DESIGN
  /* verilator lint_off PINCONNECTEMPTY */
  sl_weight_store u_dut (
      .clk_i      (clk_i),
      .rst_ni     ({3{rst_ni}}),
      .rst_vote_ni(rst_ni),
      .tick_i     (tick),
      .repair_i   (repair_i),
      .store_cmd_i(store_cmd),
      .wreq_i     (wreq_i),
      .wbus_o     (wbus),
      .store_sts_o(sts),
      .wrsp_o     (wrsp),
      .evt_o      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign active = sts.active_bank[0];
  assign sram_ready = u_dut.sram_ready;

  // PORT GRANTS
  logic [Requesters-1:0] grants;
  logic [Requesters-1:0] requests;
  logic [Requesters-1:0] grants_q;
  logic [Requesters-1:0] port_owner;

  assign grants = {
    u_dut.grant_repair,
    u_dut.u_loader.grant_i,
    u_dut.grant_window,
    u_dut.u_scrub.wb_grant_i,
    u_dut.u_scrub.read_grant_i
  };
  assign requests = {
    u_dut.repair_req, u_dut.eng_req, u_dut.win_req, u_dut.wb_req, u_dut.scrub_read_req
  };
  assign port_owner = owner_of(u_dut.port_q.ce, u_dut.port_q.op);

  // REPAIR REQUESTS IN FLIGHT
  // Entry d holds the request taken d cycles ago.
  repair_rec_t request;
  repair_rec_t [BusDelay:1] flight_q;
  logic [BankAw-1:0] grant_word;
  logic [SlotCycles-1:1] active_q;  // entry d holds the active bank of d cycles ago
  logic [SlotCycles-1:0] active_history;
  logic [CycleW-1:0] grant_mac;
  logic slot_bank;
  logic double_q;
  logic delivered;

  always_comb begin
    request.valid = repair_i.valid && repair_i.group < GroupW'(Groups) && run_i && sram_ready;
    request.group = repair_i.group;
    request.mac   = mac_of(cyc_i) == '0 ? CycleW'(SlotCycles - 1) : mac_of(cyc_i) - 1'b1;
  end

  assign grant_word = BankAw'(flight_q[GrantDelay].mac) * BankAw'(Groups) +
      BankAw'(flight_q[GrantDelay].group);
  assign delivered = !double_q;

  // A repair reads the bank that was active at the grant for MAC cycle 0 of
  // the slot it is delivered into.
  assign active_history = {active_q, active};
  assign grant_mac = mac_of(
      cyc_i >= CycleW'(SlotCycles - GrantAhead) ?
                            cyc_i + CycleW'(GrantAhead) - CycleW'(SlotCycles) :
                            cyc_i + CycleW'(GrantAhead)
  );
  assign slot_bank = active_history[grant_mac];

  // SCRUB WRITE-BACK
  // The word posted by the scrubber is traced from the SRAM read it came
  // from, and any SRAM write to that address since then marks it stale.
  logic sram_write;
  logic landing;
  logic scrub_read_q;
  logic [SramAw-1:0] sram_addr_q;
  logic posted_q;
  logic stale_q;
  logic [SramAw-1:0] posted_addr_q;
  logic [CodeW-1:0] posted_word_q;

  assign sram_write = u_dut.port_q.ce && u_dut.port_q.we;
  assign landing = sram_write && u_dut.port_q.op == StoreOpScrubWrite;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_q <= '0;
      flight_q <= '0;
      active_q <= '0;
      double_q <= 1'b0;
      scrub_read_q <= 1'b0;
      sram_addr_q <= '0;
      posted_q <= 1'b0;
      stale_q <= 1'b0;
      posted_addr_q <= '0;
      posted_word_q <= '0;
    end else begin
      grants_q <= grants;
      flight_q <= {flight_q[BusDelay-1:1], request};
      active_q <= active_history[SlotCycles-2:0];
      double_q <= u_dut.read_double;
      scrub_read_q <= u_dut.port_q.ce && !u_dut.port_q.we && u_dut.port_q.op == StoreOpScrubRead;
      sram_addr_q <= u_dut.port_q.addr;
      if (u_dut.scrub_post && scrub_read_q) begin
        posted_q <= 1'b1;
        posted_addr_q <= sram_addr_q;
        posted_word_q <= u_dut.fixed_word;
        stale_q <= sram_write && u_dut.port_q.addr == sram_addr_q;
      end else if (landing) begin
        posted_q <= 1'b0;
      end else if (sram_write && u_dut.port_q.addr == posted_addr_q) begin
        stale_q <= 1'b1;
      end
    end
  end

  // ENVIRONMENT AND PROPERTIES
`ifdef FORMAL
  logic started = 1'b0;
  logic [CycleW-1:0] cyc_q;
  logic run_q;
  logic hold_q;  // a window request waits for its response
  sl_wreq_t wreq_q;

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    cyc_q   <= cyc_i;
    run_q   <= run_i;
    hold_q  <= wreq_i.valid && !wrsp.done;
    wreq_q  <= wreq_i;
  end

  always_ff @(posedge clk_i) begin
    assume (rst_ni == started);

    // Slot counter
    assume (cyc_i < CycleW'(SlotCycles));
    if (started && run_q) begin
      assume (run_i);
      assume (cyc_i == (cyc_q == CycleW'(SlotCycles - 1) ? '0 : cyc_q + 1'b1));
    end
    if (started && run_i && !run_q) assume (cyc_i == CycleW'(1));

    // Commit sequencer, MAC array and register file
    assume (!(check_i && swap_i));
    if (check_i || swap_i) assume (u_dut.eng_idle);
    if (repair_i.valid) assume (repair_i.group < GroupW'(Groups));
    if (started && hold_q) assume (wreq_i == wreq_q);

    if (started && rst_ni) begin
`ifdef STORE_GRANT
      assert ((grants & (grants - 1'b1)) == '0);
      assert ((grants & ~requests) == '0);
      assert (port_owner == grants_q);
`endif
`ifdef STORE_REPAIR
      assert (u_dut.grant_repair == flight_q[GrantDelay].valid);
      assert (!flight_q[GrantDelay].valid || u_dut.port_d.addr == {slot_bank, grant_word});
      assert (!flight_q[BusDelay].valid || wbus.valid == {3{delivered}});
      assert (!flight_q[BusDelay].valid || !delivered || wbus.group == {3{flight_q[BusDelay].group}});
`endif
`ifdef STORE_SCRUB
      assert (!landing || (posted_q && !stale_q && u_dut.port_q.addr == posted_addr_q));
      assert (!landing || u_dut.wdata_q == posted_word_q);
`endif
    end
  end
`endif

endmodule
