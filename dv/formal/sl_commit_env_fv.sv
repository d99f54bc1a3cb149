// Commit sequencer with the real timebase and weight store, shared by the commit proofs.
module sl_commit_env_fv
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned GroupBits = $clog2(CFG.wgroups)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    bx_marker_i,
    input  sl_cmd_e                                 cmd_i,
    input  logic                                    commit_req_i,
    input  sl_tcfg_t                                tcfg_shadow_i,
    input  sl_types#(CFG)::repair_t                 repair_i,
    output logic                    [   CycleW-1:0] cyc_o,
    output logic                                    run_o,
    output logic                                    boundary_o,
    output logic                    [      BxW-1:0] bx_o,
    output logic                    [      BxW-1:0] bx_next_o,
    output logic                                    orbit_error_o,
    output sl_tcfg_t                                tcfg_o,
    output sl_slot_e                                slot_o,         // voted
    output logic                                    cfg_switch_o,   // voted
    output sl_commit_e                              commit_o,
    output logic                                    pending_o,      // voted
    output logic                                    active_bank_o,  // voted
    output logic                                    init_done_o,    // voted
    output logic                                    bus_valid_o,    // voted
    output logic                    [GroupBits-1:0] bus_group_o,    // voted
    output logic                                    port_bank_o     // bank bit of the port address
);

  localparam int unsigned BankAw = SramAw - 1;
  localparam logic [CycleW-1:0] CycFirst = '0;
  localparam logic [CycleW-1:0] CycWrite = 4'd8;
  localparam logic [2:0] SwitchStart = 3'd5;
  localparam logic [2:0] SwitchWritten = 3'd1;

  function automatic logic majority(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  sl_tick_t [2:0] tick;
  sl_slot_e [2:0] slot;
  logic [2:0] cfg_switch;
  logic [2:0] pending;
  logic [2:0] pointuse_done;
  sl_store_cmd_t store_cmd;
  sl_store_sts_t store_sts;
  sl_types #(CFG)::wbus_t wbus;
  sl_wrsp_t wrsp;
  sl_evt_t evt_store;

  // TIMEBASE
  /* verilator lint_off PINCONNECTEMPTY */
  sl_slot_count #(
      .CFG(CFG)
  ) u_count (
      .clk_i        (clk_i),
      .rst_ni       ({3{rst_ni}}),
      .bx_marker_i  (bx_marker_i),
      .cmd_i        (cmd_i),
      .orbit_len_i  (tcfg_o.orbit_len),
      .align_i      (tcfg_o.align),
      .tick_o       (tick),
      .cyc_o        (cyc_o),
      .run_o        (run_o),
      .seq_o        (),
      .bx_o         (bx_o),
      .orbit_o      (),
      .boundary_o   (boundary_o),
      .bx_next_o    (bx_next_o),
      .orbit_error_o(orbit_error_o),
      .hist_we_o    (),
      .xrec_o       (),
      .age_o        (),
      .wr_seq_o     (),
      .sync_hist_o  (),
      .link_reset_o (),
      .out_warm_o   (),
      .phase_error_o(),
      .mismatch_o   ()
  );

  // COMMIT SEQUENCER
  sl_commit_seq #(
      .CFG(CFG)
  ) u_commit (
      .clk_i          (clk_i),
      .rst_ni         ({3{rst_ni}}),
      .commit_req_i   ({3{commit_req_i}}),
      .store_sts_i    (store_sts),
      .pointuse_done_i(pointuse_done),
      .tcfg_shadow_i  (tcfg_shadow_i),
      .cyc_i          (cyc_o),
      .boundary_i     (boundary_o),
      .bx_next_i      (bx_next_o),
      .orbit_error_i  (orbit_error_o),
      .tcfg_o         (),
      .tcfg_voted_o   (tcfg_o),
      .slot_o         (slot),
      .cfg_switch_o   (cfg_switch),
      .store_cmd_o    (store_cmd),
      .commit_o       (commit_o),
      .pending_o      (pending),
      .commit_err_o   (),
      .loaded_o       (),
      .set_id_o       (),
      .mismatch_o     ()
  );

  // WEIGHT STORE
  // The weight window stays idle, because a window access is served only
  // while the loader is idle and below it in priority.
  sl_weight_store #(
      .CFG(CFG)
  ) u_store (
      .clk_i      (clk_i),
      .rst_ni     ({3{rst_ni}}),
      .rst_vote_ni(rst_ni),
      .tick_i     (tick),
      .repair_i   (repair_i),
      .store_cmd_i(store_cmd),
      .wreq_i     ('0),
      .wbus_o     (wbus),
      .store_sts_o(store_sts),
      .wrsp_o     (wrsp),
      .evt_o      (evt_store)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // POINT OF USE
  // The frame builder's counter: loaded by the switch pulse, counted down in
  // cycle 0 and pulsed in cycle 8 once the frame read in x_0 is written.
  logic [2:0] switch_q;
  logic pointuse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_q   <= '0;
      pointuse_q <= 1'b0;
    end else begin
      if (cfg_switch_o) begin
        switch_q <= SwitchStart;
      end else if (run_o && cyc_o == CycFirst && switch_q != '0) begin
        switch_q <= switch_q - 1'b1;
      end
      pointuse_q <= run_o && cyc_o == CycWrite && switch_q == SwitchWritten;
    end
  end

  assign pointuse_done = {3{pointuse_q}};

  // VOTED VIEWS
  assign slot_o = (slot[0] == slot[1]) ? slot[0] : slot[2];
  assign cfg_switch_o = majority(cfg_switch);
  assign pending_o = majority(pending);
  assign active_bank_o = majority(store_sts.active_bank);
  assign init_done_o = majority(store_sts.init_done);
  assign bus_valid_o = majority(wbus.valid);
  assign bus_group_o = (wbus.group[0] == wbus.group[1]) ? wbus.group[0] : wbus.group[2];

  assign port_bank_o = u_store.port_q.addr[BankAw];

  // ENVIRONMENT
  // The register file validates a commit and refuses shadow writes while one
  // is pending, and the MAC array names only existing groups.
`ifdef FORMAL
  sl_tcfg_t shadow_q;
  logic started = 1'b0;

  always_ff @(posedge clk_i) begin
    started  <= 1'b1;
    shadow_q <= tcfg_shadow_i;
    assume (tcfg_shadow_i.latency >= LatencyW'(8) && tcfg_shadow_i.latency <= LatencyW'(16));
    assume (tcfg_shadow_i.align >= AlignW'(1));
    assume (LatencyW'(tcfg_shadow_i.align) + LatencyW'(5) <= tcfg_shadow_i.latency);
    assume (tcfg_shadow_i.orbit_len >= BxW'(CFG.min_orbit));
    if (started && pending_o) assume (tcfg_shadow_i == shadow_q);
    if (repair_i.valid) assume (int'(repair_i.group) < CFG.wgroups);
  end

  // SEQUENCER AND LOADER INVARIANTS
  // Both commit proofs need them for induction. They hold with or without
  // ring repairs and at any number of weight groups.
  localparam int unsigned ProgressW = $clog2(CFG.wgroups + 1);

  typedef enum logic [2:0] {
    EngInit,
    EngIdle,
    EngCheck,
    EngLoadWait,
    EngLoad,
    EngCopyRead,
    EngCopyWait,
    EngCopyWrite
  } eng_e;

  eng_e eng;
  logic check_started;
  logic load_seen;
  logic copy_seen;
  logic check_pulse;
  logic swap_pulse;
  logic check_done_pulse;
  logic check_fail_pulse;
  logic load_done_pulse;
  logic load_fail_pulse;
  logic copy_done_pulse;

  assign eng = eng_e'(u_store.u_loader.eng_q.state);
  assign check_started = u_commit.commit_q.check_started;
  assign load_seen = u_commit.commit_q.load_seen;
  assign copy_seen = u_commit.commit_q.copy_seen;
  assign check_pulse = u_commit.pulse_q.check;
  assign swap_pulse = u_commit.pulse_q.swap;
  assign check_done_pulse = u_store.u_loader.pulse_copies[0].check_done;
  assign check_fail_pulse = u_store.u_loader.pulse_copies[0].check_fail;
  assign load_done_pulse = u_store.u_loader.pulse_copies[0].load_done;
  assign load_fail_pulse = u_store.u_loader.pulse_copies[0].load_fail;
  assign copy_done_pulse = u_store.u_loader.pulse_copies[0].copy_done;

  always_ff @(posedge clk_i) begin
    if (started && rst_ni) begin
      assert (cyc_o <= CycleW'(CFG.slot_cycles - 1));
      if (commit_o inside {CommitLoad, CommitSwitch, CommitCopy}) assert (run_o);
      for (int unsigned m = 0; m < CFG.ring_depth; m++) begin
        assert (u_store.u_loader.eng_q.progress[m] <= ProgressW'(CFG.wgroups));
      end

      // Check
      if (commit_o == CommitIdle) assert (eng inside {EngInit, EngIdle});
      if (eng == EngInit) assert (commit_o inside {CommitIdle, CommitCheck} && !check_started);
      assert (32'(u_store.fill_q) <= CFG.wgroups + 3);
      if (eng == EngInit) assert (u_store.fill_q == '0);
      if (!u_store.init_done) begin
        assert (eng inside {EngInit, EngIdle} && !check_started && !check_pulse && !swap_pulse);
        assert (commit_o inside {CommitIdle, CommitCheck});
      end
      if (eng == EngCheck) assert (commit_o == CommitCheck && check_started);
      if (check_pulse) assert (commit_o == CommitCheck && eng == EngIdle && check_started);
      if (check_done_pulse || check_fail_pulse) assert (commit_o == CommitCheck && check_started);
      if (commit_o == CommitCheck && check_started && eng == EngIdle) begin
        assert (check_pulse || check_done_pulse || check_fail_pulse);
      end
      if (commit_o inside {CommitCheck, CommitArmed}) assert (!load_seen && !copy_seen);
      if (commit_o == CommitArmed) begin
        assert (eng == EngIdle && !check_pulse && !swap_pulse);
        assert (!check_done_pulse && !check_fail_pulse && !load_done_pulse && !load_fail_pulse &&
                !copy_done_pulse);
      end

      // Load and copy
      if (swap_pulse) assert (commit_o == CommitLoad && eng == EngIdle);
      if (eng inside {EngLoadWait, EngLoad}) begin
        assert (commit_o == CommitLoad && !load_seen && !load_done_pulse);
      end
      if (load_done_pulse) assert (commit_o == CommitLoad && eng == EngCopyRead);
      if (load_fail_pulse) assert (commit_o == CommitLoad);
      if (copy_done_pulse || check_done_pulse || check_fail_pulse || load_fail_pulse) begin
        assert (eng == EngIdle);
      end
      if (copy_done_pulse || eng inside {EngCopyRead, EngCopyWait, EngCopyWrite}) begin
        assert (commit_o inside {CommitLoad, CommitSwitch, CommitCopy} &&
                (load_seen || load_done_pulse));
      end
      if (copy_seen && commit_o inside {CommitLoad, CommitSwitch, CommitCopy}) begin
        assert (eng == EngIdle);
      end
      if (commit_o == CommitLoad && eng == EngIdle) begin
        assert (swap_pulse || load_fail_pulse || (load_seen && (copy_seen || copy_done_pulse)));
      end
      if (commit_o inside {CommitSwitch, CommitCopy}) begin
        assert (load_seen && (eng != EngIdle || copy_seen || copy_done_pulse));
      end
    end
  end
`endif

endmodule
