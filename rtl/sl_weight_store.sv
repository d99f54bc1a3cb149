// Weight store: SRAM port arbitration, ring delivery, repair and the weight window.
module sl_weight_store
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    parameter type wreq_t = sl_wreq_t,
    parameter type wrsp_t = sl_wrsp_t
) (
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The submodule assertions use the resets as their disable condition.
    input  logic                    [2:0] rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          rst_vote_ni,
    input  sl_tick_t                [2:0] tick_i,
    input  sl_types#(CFG)::repair_t       repair_i,
    input  sl_store_cmd_t                 store_cmd_i,
    input  wreq_t                         wreq_i,
    output sl_types#(CFG)::wbus_t         wbus_o,
    output sl_store_sts_t                 store_sts_o,
    output wrsp_t                         wrsp_o,
    output sl_evt_t                       evt_o
);

  localparam int unsigned MacCycles = CFG.ring_depth;
  localparam int unsigned MacW = $clog2(MacCycles);
  localparam int unsigned Groups = CFG.wgroups;
  localparam int unsigned GroupBits = $clog2(CFG.wgroups);
  localparam int unsigned LanesPerWord = CFG.lanes_per_word;
  localparam int unsigned BankAw = SramAw - 1;
  localparam int unsigned CodeW = WordW + sl_ecc_bits(WordW);
  localparam int unsigned ReadAhead = 3;  // grant, address and data stages ahead of the bus
  localparam int unsigned GrantPhase = int'(CycMac0) - ReadAhead;  // grant cycle for MAC cycle 0
  localparam int unsigned RepairDelay = MacCycles - ReadAhead - 1;

  // PORT PIPELINE TYPES
  typedef struct packed {
    logic                 ce;
    logic                 we;
    logic [SramAw-1:0]    addr;
    sl_store_op_e         op;
    logic [GroupBits-1:0] group;
    logic                 last;
  } port_t;

  typedef struct packed {
    sl_store_op_e op;
    logic [GroupBits-1:0] group;
    logic last;
    logic [SramAw-1:0] addr;
  } result_t;

  typedef struct packed {
    logic valid;
    logic [GroupBits-1:0] group;
  } bus_t;

  typedef enum logic [1:0] {
    WinIdle,
    WinBusy,
    WinDone
  } win_state_e;

  typedef struct packed {
    logic refused;
    logic single_err;
    logic double_err;
    logic [WordW-1:0] rdata;
  } win_rsp_t;

  // SRAM bit of each codeword bit, for the layout {overall parity, check bits, data}
  function automatic int unsigned sram_bit(input int unsigned code_bit);
    int unsigned data_bit;
    int unsigned check_bit;
    data_bit  = 0;
    check_bit = 0;
    for (int unsigned p = 1; p < CodeW; p++) begin
      if (p == code_bit + 1) begin
        return (p & (p - 1)) == 0 ? WordW + check_bit : data_bit;
      end
      if ((p & (p - 1)) == 0) begin
        check_bit++;
      end else begin
        data_bit++;
      end
    end
    return CodeW - 1;
  endfunction

  function automatic logic is_read(input sl_store_op_e op);
    return op inside {StoreOpLoad, StoreOpRepair, StoreOpCheck, StoreOpCopyRead, StoreOpWinRead,
                      StoreOpScrubRead};
  endfunction

  function automatic logic majority(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  // VOTED INPUTS
  typedef struct packed {
    logic [CycleW-1:0] cyc;
    logic run;
  } phase_t;

  phase_t [2:0] phase_copies;
  phase_t phase;
  logic swap;
  logic check;
  logic [MacW-1:0] grant_mac;  // MAC cycle in which a read granted now is on the bus

  for (genvar k = 0; k < 3; k++) begin : g_phase
    assign phase_copies[k].cyc = tick_i[k].cyc;
    assign phase_copies[k].run = tick_i[k].run;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // The timing unit counts disagreement between its own copies.
  sl_voter #(
      .WIDTH($bits(phase_t))
  ) u_tick_vote (
      .in_i      (phase_copies),
      .out_o     (phase),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign swap  = majority(store_cmd_i.swap);
  assign check = majority(store_cmd_i.check);
  always_comb begin
    if (phase.cyc >= CycleW'(GrantPhase)) begin
      grant_mac = MacW'(phase.cyc - CycleW'(GrantPhase));
    end else begin
      grant_mac = MacW'(phase.cyc + CycleW'(MacCycles - GrantPhase));
    end
  end

  // ACTIVE BANK
  logic active_q;
  logic active_next;
  logic [2:0] active_copies;
  logic active_mismatch;

  assign active_next = active_q ^ swap;

  sl_tmr_reg #(
      .WIDTH(1)
  ) u_active (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{active_next}}),
      .q_o       (active_q),
      .copies_o  (active_copies),
      .mismatch_o(active_mismatch)
  );

  // BANK OF THE SLOT BEING GRANTED
  // A repair reads the bank latched at the grant for MAC cycle 0 of its slot,
  // because reads granted in cycles 1 to 3 of x_w, after the swap, land in
  // the last MAC cycles of a slot that still runs the old set. The old bank
  // is not written before the copy step.
  logic slot_bank;
  logic slot_bank_q;
  logic slot_bank_mismatch;

  assign slot_bank = (grant_mac == '0) ? active_q : slot_bank_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH(1)
  ) u_slot_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{slot_bank}}),
      .q_o       (slot_bank_q),
      .copies_o  (),
      .mismatch_o(slot_bank_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SIGNALS OF THE PORT PIPELINE
  port_t port_d;
  port_t port_q;
  logic port_mismatch;
  logic [CodeW-1:0] wdata_d;
  logic [CodeW-1:0] wdata_q;
  result_t result_d;
  /* verilator lint_off UNUSEDSIGNAL */
  result_t result_q;  // the voted group is unused, each bus copy takes its own
  /* verilator lint_on UNUSEDSIGNAL */
  result_t [2:0] result_copies;
  logic result_mismatch;
  logic [CodeW-1:0] sram_rdata;
  logic [CodeW-1:0] sram_code;  // read word in codeword order
  logic [WordW-1:0] read_data;
  logic read_single;
  logic read_double;
  logic result_read;
  logic [CodeW-1:0] fixed_word;

  // REPAIR QUEUE
  // A repair is read RepairDelay cycles after it arrives, which puts it on the
  // bus in its own MAC cycle of the next slot.
  logic sram_ready;  // SRAM initialization done
  logic repair_in;
  logic [RepairDelay-1:0] repair_valid_q;
  logic repair_mismatch;
  logic [RepairDelay-1:0][GroupBits-1:0] repair_group_q;
  logic repair_req;
  logic [GroupBits-1:0] repair_group;
  logic [BankAw-1:0] repair_word;

  assign repair_in = repair_i.valid && (int'(repair_i.group) < Groups) && phase.run && sram_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH(RepairDelay)
  ) u_repair (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{{repair_valid_q[RepairDelay-2:0], repair_in}}}),
      .q_o       (repair_valid_q),
      .copies_o  (),
      .mismatch_o(repair_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    repair_group_q <= {repair_group_q[RepairDelay-2:0], repair_i.group};
  end

  assign repair_req   = repair_valid_q[RepairDelay-1];
  assign repair_group = repair_group_q[RepairDelay-1];
  assign repair_word  = BankAw'(grant_mac) * BankAw'(Groups) + BankAw'(repair_group);

  // LOADER, CHECK AND COPY
  logic eng_req;
  sl_store_op_e eng_op;
  logic eng_we;
  logic [SramAw-1:0] eng_addr;
  logic [GroupBits-1:0] eng_group;
  logic eng_last;
  logic [CodeW-1:0] eng_wdata;
  logic eng_mismatch;
  logic load_live;
  logic eng_idle;
  logic load_in_flight;
  logic grant_engine;

  assign load_in_flight = (port_q.op == StoreOpLoad) || (result_q.op == StoreOpLoad);

  /* verilator lint_off PINCONNECTEMPTY */
  // The status copies of INIT_DONE come from the ring fill below.
  sl_weight_loader #(
      .CFG(CFG)
  ) u_loader (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_q),
      .swap_i            (swap),
      .check_i           (check),
      .mac_cycle_i       (grant_mac),
      .grant_i           (grant_engine),
      .load_in_flight_i  (load_in_flight),
      .result_op_i       (result_q.op),
      .result_last_i     (result_q.last),
      .double_i          (read_double),
      .fixed_word_i      (fixed_word),
      .req_o             (eng_req),
      .op_o              (eng_op),
      .we_o              (eng_we),
      .addr_o            (eng_addr),
      .group_o           (eng_group),
      .last_o            (eng_last),
      .wdata_o           (eng_wdata),
      .load_live_o       (load_live),
      .idle_o            (eng_idle),
      .init_done_o       (sram_ready),
      .init_done_copies_o(),
      .check_done_o      (store_sts_o.check_done),
      .check_fail_o      (store_sts_o.check_fail),
      .load_done_o       (store_sts_o.load_done),
      .load_fail_o       (store_sts_o.load_fail),
      .copy_done_o       (store_sts_o.copy_done),
      .mismatch_o        (eng_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign store_sts_o.active_bank = active_copies;

  // RING FILL
  // The rings are not reset. After the SRAM initialization their power-up
  // content fails parity and is replaced by repairs from the zeroed bank, one
  // group per MAC cycle and slot. INIT_DONE waits FillSlots running slots, so
  // these repairs end before any window access, check or load, and none of
  // them is counted.
  localparam int unsigned FillSlots = Groups + 3;
  localparam int unsigned FillW = $clog2(FillSlots + 1);

  logic [FillW-1:0] fill_q;
  logic [FillW-1:0] fill_d;
  logic [2:0][FillW-1:0] fill_copies;
  logic fill_mismatch;
  logic init_done;

  always_comb begin
    fill_d = fill_q;
    if (sram_ready && phase.run && grant_mac == '0 && !init_done) begin
      fill_d = fill_q + 1'b1;
    end
  end

  sl_tmr_reg #(
      .WIDTH(FillW)
  ) u_fill (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{fill_d}}),
      .q_o       (fill_q),
      .copies_o  (fill_copies),
      .mismatch_o(fill_mismatch)
  );

  assign init_done = fill_q == FillW'(FillSlots);

  for (genvar k = 0; k < 3; k++) begin : g_init_done
    assign store_sts_o.init_done[k] = fill_copies[k] == FillW'(FillSlots);
  end

  // WEIGHT WINDOW
  win_state_e win_q;
  win_state_e win_d;
  logic [$bits(win_state_e)-1:0] win_raw;
  logic win_mismatch;
  logic win_open;
  logic win_refuse;
  logic win_req;
  logic grant_window;
  logic [CodeW-1:0] win_code;
  logic [CodeW-1:0] win_word;
  win_rsp_t rsp_q;

  // A window access waits while the store initializes, checks, loads or
  // copies. It then never meets a half-copied bank, and a write is refused
  // by the bank roles of the cycle in which it is served.
  assign win_open = init_done && eng_idle && !check && !swap;
  assign win_refuse = wreq_i.write && (wreq_i.addr[BankAw] == active_q);
  assign win_req = (win_q == WinIdle) && wreq_i.valid && win_open && !win_refuse;

  always_comb begin
    win_d = win_q;
    unique case (win_q)
      WinIdle: begin
        if (wreq_i.valid && win_open && win_refuse) begin
          win_d = WinDone;
        end else if (grant_window) begin
          win_d = WinBusy;
        end
      end
      WinBusy: begin
        if (result_q.op inside {StoreOpWinRead, StoreOpWinWrite}) begin
          win_d = WinDone;
        end
      end
      default: win_d = WinIdle;
    endcase
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH($bits(win_state_e))
  ) u_win (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{win_d}}),
      .q_o       (win_raw),
      .copies_o  (),
      .mismatch_o(win_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign win_q = win_state_e'(win_raw);

  sl_secded_enc #(
      .DATA_W(WordW)
  ) u_win_enc (
      .data_i(wreq_i.wdata),
      .code_o(win_code)
  );

  // The bit positions are localparams, so each layout is plain wiring.
  for (genvar c = 0; c < CodeW; c++) begin : g_win_layout
    localparam int unsigned Bit = sram_bit(c);
    assign win_word[Bit] = win_code[c];
  end

  always_ff @(posedge clk_i) begin
    if (win_q == WinIdle && wreq_i.valid && win_open && win_refuse) begin
      rsp_q <= '{refused: 1'b1, single_err: 1'b0, double_err: 1'b0, rdata: '0};
    end else if (result_q.op == StoreOpWinRead) begin
      rsp_q <= '{
          refused: 1'b0,
          single_err: read_single,
          double_err: read_double,
          rdata: read_data
      };
    end else if (result_q.op == StoreOpWinWrite) begin
      rsp_q <= '0;
    end
  end

  always_comb begin
    wrsp_o = '0;
    wrsp_o.done = win_q == WinDone;
    if (win_q == WinDone) begin
      wrsp_o.refused = rsp_q.refused;
      wrsp_o.single_err = rsp_q.single_err;
      wrsp_o.double_err = rsp_q.double_err;
      wrsp_o.rdata = rsp_q.rdata;
    end
  end

  // SCRUBBER
  logic scrub_read_req;
  logic [SramAw-1:0] scrub_read_addr;
  logic wb_req;
  logic [SramAw-1:0] wb_addr;
  logic [CodeW-1:0] wb_word;
  logic scrub_post;
  logic scrub_mismatch;
  logic grant_repair;
  logic grant_wb;
  logic grant_scrub;
  logic other_write;
  logic [SramAw-1:0] other_write_addr;

  // Built from the requests above the scrubber only, so that the post does
  // not loop back through the grant of its own read.
  assign other_write = (grant_engine && eng_we) || (grant_window && wreq_i.write);
  assign other_write_addr = grant_engine ? eng_addr : wreq_i.addr;

  sl_weight_scrub u_scrub (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (sram_ready),
      .read_grant_i  (grant_scrub),
      .wb_grant_i    (grant_wb),
      .write_grant_i (other_write),
      .write_addr_i  (other_write_addr),
      .stage_write_i (port_q.ce && port_q.we),
      .stage_addr_i  (port_q.addr),
      .result_valid_i(result_q.op == StoreOpScrubRead),
      .result_addr_i (result_q.addr),
      .single_i      (read_single),
      .fixed_word_i  (fixed_word),
      .read_req_o    (scrub_read_req),
      .read_addr_o   (scrub_read_addr),
      .wb_req_o      (wb_req),
      .wb_addr_o     (wb_addr),
      .wb_word_o     (wb_word),
      .post_o        (scrub_post),
      .mismatch_o    (scrub_mismatch)
  );

  // ARBITRATION
  assign grant_repair = repair_req;
  assign grant_engine = eng_req && !repair_req;
  assign grant_window = win_req && !repair_req && !eng_req;
  assign grant_wb = wb_req && !repair_req && !eng_req && !win_req;
  assign grant_scrub = scrub_read_req && !repair_req && !eng_req && !win_req && !wb_req;

  always_comb begin
    port_d  = '0;
    wdata_d = eng_wdata;
    if (grant_repair) begin
      port_d.ce = 1'b1;
      port_d.addr = {slot_bank, repair_word};
      port_d.op = StoreOpRepair;
      port_d.group = repair_group;
    end else if (grant_engine) begin
      port_d.ce = 1'b1;
      port_d.we = eng_we;
      port_d.addr = eng_addr;
      port_d.op = eng_op;
      port_d.group = eng_group;
      port_d.last = eng_last;
    end else if (grant_window) begin
      port_d.ce = 1'b1;
      port_d.we = wreq_i.write;
      port_d.addr = wreq_i.addr;
      port_d.op = wreq_i.write ? StoreOpWinWrite : StoreOpWinRead;
      wdata_d = win_word;
    end else if (grant_wb) begin
      port_d.ce = 1'b1;
      port_d.we = 1'b1;
      port_d.addr = wb_addr;
      port_d.op = StoreOpScrubWrite;
      wdata_d = wb_word;
    end else if (grant_scrub) begin
      port_d.ce   = 1'b1;
      port_d.addr = scrub_read_addr;
      port_d.op   = StoreOpScrubRead;
    end
  end

  // ADDRESS STAGE
  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value drives the macro.
  sl_tmr_reg #(
      .WIDTH($bits(port_t))
  ) u_port (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{port_d}}),
      .q_o       (port_q),
      .copies_o  (),
      .mismatch_o(port_mismatch)
  );

  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk_i) begin
    wdata_q <= wdata_d;
  end

  sl_sram_weight u_sram (
      .clk_i  (clk_i),
      .ce_i   (port_q.ce),
      .we_i   (port_q.we),
      .addr_i (port_q.addr),
      .wdata_i(wdata_q),
      .rbank_i(result_q.addr[SramAw-1]),
      .rdata_o(sram_rdata)
  );

  // DATA STAGE
  // A scrub read behind a post is squashed here, because the rewound pointer
  // reads it again.
  always_comb begin
    result_d.op = port_q.op;
    result_d.group = port_q.group;
    result_d.last = port_q.last;
    result_d.addr = port_q.addr;
    if (scrub_post && port_q.op == StoreOpScrubRead) begin
      result_d.op = StoreOpNone;
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(result_t))
  ) u_result (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{result_d}}),
      .q_o       (result_q),
      .copies_o  (result_copies),
      .mismatch_o(result_mismatch)
  );

  for (genvar c = 0; c < CodeW; c++) begin : g_read_layout
    localparam int unsigned Bit = sram_bit(c);
    assign sram_code[c] = sram_rdata[Bit];
  end

  sl_secded_dec #(
      .DATA_W(WordW)
  ) u_dec (
      .code_i  (sram_code),
      .data_o  (read_data),
      .single_o(read_single),
      .double_o(read_double)
  );

  // Write-back and copy word. A double error is kept as read.
  logic [CodeW-1:0] read_code;
  logic [CodeW-1:0] read_word;

  sl_secded_enc #(
      .DATA_W(WordW)
  ) u_fix_enc (
      .data_i(read_data),
      .code_o(read_code)
  );

  for (genvar c = 0; c < CodeW; c++) begin : g_fix_layout
    localparam int unsigned Bit = sram_bit(c);
    assign read_word[Bit] = read_code[c];
  end

  assign fixed_word  = read_double ? sram_rdata : read_word;
  assign result_read = is_read(result_q.op);

  // WEIGHT BUS
  // Each copy of valid and group follows its own copy of the data stage.
  // Loader reads still in flight when the loader fails are dropped.
  bus_t [2:0] bus_d;
  /* verilator lint_off UNUSEDSIGNAL */
  bus_t bus_q;  // voted copy for the assertions
  /* verilator lint_on UNUSEDSIGNAL */
  bus_t [2:0] bus_copies;
  logic bus_mismatch;
  logic [LanesPerWord-1:0][RingWordW-1:0] word_q;
  logic repair_delivered;

  for (genvar k = 0; k < 3; k++) begin : g_bus
    assign bus_d[k].valid = !read_double &&
        ((result_copies[k].op == StoreOpLoad && load_live) ||
         result_copies[k].op == StoreOpRepair);
    assign bus_d[k].group = result_copies[k].group;
    assign wbus_o.valid[k] = bus_copies[k].valid;
    assign wbus_o.group[k] = bus_copies[k].group;
  end

  sl_tmr_reg #(
      .WIDTH($bits(bus_t))
  ) u_bus (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (bus_d),
      .q_o       (bus_q),
      .copies_o  (bus_copies),
      .mismatch_o(bus_mismatch)
  );

  // Parity comes from the decoder output, so a flip in this register leaves a
  // ring word that fails parity on its next pass.
  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < LanesPerWord; b++) begin
      word_q[b] <= {^read_data[WeightW*b+:WeightW], read_data[WeightW*b+:WeightW]};
    end
  end

  assign wbus_o.word = word_q;
  assign repair_delivered = (result_q.op == StoreOpRepair) && !read_double && init_done;

  // EVENTS
  // Copies leave reset up to a cycle apart and disagree until the last one
  // has run a cycle, so mismatches are counted from the third cycle on.
  sl_evt_t evt_d;
  sl_evt_t evt_q;
  logic [1:0] released_q;
  logic tmr_mismatch;

  assign tmr_mismatch = active_mismatch || fill_mismatch || slot_bank_mismatch ||
                        repair_mismatch || eng_mismatch || win_mismatch || scrub_mismatch ||
                        port_mismatch || result_mismatch || bus_mismatch;

  always_comb begin
    evt_d = '0;
    evt_d[EvTmrStore] = tmr_mismatch && released_q[1];
    evt_d[EvSramSingle] = result_read && read_single;
    evt_d[EvSramDouble] = result_read && read_double;
    evt_d[EvRingRepair] = repair_delivered;
  end

  always_ff @(posedge clk_i or negedge rst_vote_ni) begin
    if (!rst_vote_ni) begin
      evt_q <= '0;
      released_q <= '0;
    end else begin
      evt_q <= evt_d;
      released_q <= {released_q[0], 1'b1};
    end
  end

  assign evt_o = evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $onehot0(
      {grant_repair, grant_engine, grant_window, grant_wb, grant_scrub}
  ));
  a_window_held :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    win_q == WinBusy |-> wreq_i.valid && $stable(
      wreq_i
  ));
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) wrsp_o.done |=> !wrsp_o.done);
  a_repair_group :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    repair_i.valid && phase.run |-> int'(repair_i.group) < Groups);
  a_window_open :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    grant_window |-> init_done && !load_live);
  a_no_active_write :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    grant_window && wreq_i.write |-> wreq_i.addr[BankAw] != active_q);
  a_bus_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !$isunknown(
      wbus_o.valid
  ) && !$isunknown(
      wbus_o.group
  ));
  a_bus_word_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) bus_q.valid |-> !$isunknown(
      wbus_o.word
  ));
  a_write_data_stage :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    port_q.ce && port_q.we |-> port_q.op inside {StoreOpInit, StoreOpCopyWrite, StoreOpWinWrite,
                                                 StoreOpScrubWrite});

  // Ring repair
  localparam int unsigned RequestToBus = CFG.slot_cycles - 1;  // to MAC cycle m of the next slot

  function automatic logic [CycleW-1:0] mac_cycle_of(input logic [CycleW-1:0] cyc);
    return (cyc >= CycMac0) ? cyc - CycMac0 : cyc + CycleW'(CFG.slot_cycles) - CycMac0;
  endfunction

  // MAC cycle of the parity failure named by a request in crossing cycle cyc
  function automatic logic [CycleW-1:0] failed_mac(input logic [CycleW-1:0] cyc);
    return (mac_cycle_of(cyc) == '0) ? CycleW'(CFG.slot_cycles - 1) : mac_cycle_of(cyc) - 1'b1;
  endfunction

  function automatic logic [BankAw-1:0] repair_target(input logic [CycleW-1:0] cyc,
                                                      input logic [GroupBits-1:0] group);
    return BankAw'(failed_mac(cyc)) * BankAw'(Groups) + BankAw'(group);
  endfunction

  // A request sampled before a reset would be compared with the pipeline after
  // it, so the checks start only once the SRAM initialization is done again.
  a_repair_grant :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) sram_ready && $past(
      repair_in, RequestToBus - ReadAhead
  ) |-> grant_repair && port_d.addr[BankAw-1:0] == repair_target(
      $past(phase.cyc, RequestToBus - ReadAhead), $past(repair_i.group, RequestToBus - ReadAhead)
  ));
  a_repair_requested :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) grant_repair |-> $past(
      repair_in, RequestToBus - ReadAhead
  ));
  a_repair_bus :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) sram_ready && $past(
      repair_in, RequestToBus
  ) |-> wbus_o.valid == {3{!$past(
      read_double
  )}});
  a_repair_bus_group :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) sram_ready && $past(
      repair_in, RequestToBus
  ) && wbus_o.valid != '0 |-> wbus_o.group == {3{$past(
      repair_i.group, RequestToBus
  )}});

  // Repair bank
  // The delivery slot runs the set of the bank that was active at the grant
  // for its MAC cycle 0, grant_mac cycles ago.
  a_repair_bank_first :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    grant_repair && grant_mac == '0 |-> port_d.addr[BankAw] == active_q);
  for (genvar m = 1; m < MacCycles; m++) begin : g_repair_bank
    a_repair_bank :
    assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $past(
        phase.run, m
    ) && grant_repair && grant_mac == MacW'(m) |-> port_d.addr[BankAw] == $past(
        active_q, m
    ));
  end

  // Scrub write-back
  a_scrub_fresh :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    port_q.ce && port_q.we && port_q.op != StoreOpScrubWrite |->
      !(wb_req && port_q.addr == wb_addr) && !(scrub_post && port_q.addr == result_q.addr));
`endif

endmodule
