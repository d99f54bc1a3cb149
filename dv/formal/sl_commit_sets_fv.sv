// Proof harness: a slot marked with a weight set uses only ring words of that set.
module sl_commit_sets_fv
  import sl_pkg::*;
#(
    parameter int unsigned GROUPS = SL_CFG.wgroups,
    localparam int unsigned GroupBits = $clog2(GROUPS)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     bx_marker_i,
    input sl_cmd_e                  cmd_i,
    input logic                     commit_req_i,
    input sl_tcfg_t                 tcfg_shadow_i,
    input logic                     repair_valid_i,
    input logic     [GroupBits-1:0] repair_group_i
);

  // CONFIGURATION
  // GROUPS below SL_CFG.wgroups gives a reduced store with the same timing.
  function automatic sl_cfg_t harness_cfg();
    sl_cfg_t cfg;
    cfg = SL_CFG;
    cfg.wgroups = GROUPS;
    cfg.bank_words = GROUPS * SL_CFG.ring_depth;
    return cfg;
  endfunction

  localparam sl_cfg_t Cfg = harness_cfg();

  logic [CycleW-1:0] cyc;
  logic run;
  sl_commit_e state;
  sl_slot_e slot;
  logic cfg_switch;
  logic active_bank;
  logic bus_valid;
  logic [GroupBits-1:0] bus_group;
  logic port_bank;
  sl_types #(Cfg)::repair_t repair;

  assign repair.valid = repair_valid_i;
  assign repair.group = repair_group_i;

  /* verilator lint_off PINCONNECTEMPTY */
  sl_commit_env_fv #(
      .CFG(Cfg)
  ) u_env (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bx_marker_i  (bx_marker_i),
      .cmd_i        (cmd_i),
      .commit_req_i (commit_req_i),
      .tcfg_shadow_i(tcfg_shadow_i),
      .repair_i     (repair),
      .cyc_o        (cyc),
      .run_o        (run),
      .boundary_o   (),
      .bx_o         (),
      .bx_next_o    (),
      .orbit_error_o(),
      .tcfg_o       (),
      .slot_o       (slot),
      .cfg_switch_o (cfg_switch),
      .commit_o     (state),
      .pending_o    (),
      .active_bank_o(active_bank),
      .init_done_o  (),
      .bus_valid_o  (bus_valid),
      .bus_group_o  (bus_group),
      .port_bank_o  (port_bank)
  );

  // WEIGHT SETS
  logic marked;
  logic words_of_set;

  sl_set_track_fv #(
      .CFG(Cfg)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cyc_i         (cyc),
      .run_i         (run),
      .slot_i        (slot),
      .cfg_switch_i  (cfg_switch),
      .active_bank_i (active_bank),
      .bus_valid_i   (bus_valid),
      .bus_group_i   (bus_group),
      .port_bank_i   (port_bank),
      .bus_bank_o    (),
      .set_bank_o    (),
      .label_o       (),
      .marked_o      (marked),
      .words_of_set_o(words_of_set)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FIRST CROSSING OF THE WINDOW
  // The banks swap at the end of cycle 0 of x_w, while the slot read in
  // x_w - 1 still runs the old set up to cycle 6.
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
    end else if (state != CommitLoad) begin
      first_q <= 1'b1;
    end else if (run && cyc == CycleW'(Cfg.slot_cycles - 1)) begin
      first_q <= 1'b0;
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  localparam int unsigned Depth = Cfg.ring_depth;
  localparam int unsigned ProgressW = $clog2(GROUPS + 1);
  localparam int unsigned LastCyc = Cfg.slot_cycles - 1;
  localparam int unsigned OldLast = 6;  // last crossing cycle of the slot read in x_w - 1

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

  logic started = 1'b0;
  logic loaded;
  logic load_seen;
  logic swap_pulse;
  logic load_done_pulse;
  logic load_fail_pulse;
  logic active;
  logic slot_bank;
  eng_e eng;
  logic [Depth-1:0][ProgressW-1:0] progress;
  sl_store_op_e port_op;
  sl_store_op_e result_op;
  logic [GroupBits-1:0] port_group;
  logic [GroupBits-1:0] result_group;
  logic port_bank_bit;
  logic result_bank_bit;
  logic bus_on;
  logic in_first;
  logic old_bank;
  logic steady;

  assign loaded = u_env.u_commit.commit_q.loaded;
  assign load_seen = u_env.load_seen;
  assign swap_pulse = u_env.swap_pulse;
  assign load_done_pulse = u_env.load_done_pulse;
  assign load_fail_pulse = u_env.load_fail_pulse;
  assign active = u_env.u_store.active_q;
  assign slot_bank = u_env.u_store.slot_bank_q;
  assign eng = eng_e'(u_env.u_store.u_loader.eng_q.state);
  assign progress = u_env.u_store.u_loader.eng_q.progress;
  assign port_op = u_env.u_store.port_q.op;
  assign result_op = u_env.u_store.result_q.op;
  assign port_group = u_env.u_store.port_q.group;
  assign result_group = u_env.u_store.result_q.group;
  assign port_bank_bit = u_env.u_store.port_q.addr[SramAw-1];
  assign result_bank_bit = u_env.u_store.result_q.addr[SramAw-1];
  assign bus_on = run && bus_valid;

  // In the window the old bank is the shadow one, once the swap has landed at
  // the end of cycle 0.
  assign in_first = state == CommitLoad && first_q;
  assign old_bank = (in_first && cyc == '0) ? active : !active;
  // Every ring word comes from the active bank.
  assign steady = (loaded && state inside {CommitIdle, CommitCheck, CommitArmed}) ||
      state inside {CommitSwitch, CommitCopy} ||
      (state == CommitLoad && (load_seen || load_done_pulse));

  // Position c of the ring head holds the word of MAC cycle (c + 4) mod 11,
  // which the loader reads in crossing cycle c - 3.
  function automatic int unsigned mac_of(input int unsigned position);
    return (position + Depth - int'(CycMac0)) % Depth;
  endfunction

  // A loader word for position c is in the port, data or bus stage 2, 1 or 0
  // cycles before crossing cycle c.
  function automatic logic load_in_flight(input int unsigned position, input int unsigned group);
    int unsigned ahead;
    ahead = (position + Depth - int'(cyc)) % Depth;
    return (ahead == 2 && port_op == StoreOpLoad && int'(port_group) == group) ||
        (ahead == 1 && result_op == StoreOpLoad && int'(result_group) == group) ||
        (ahead == 0 && bus_on && int'(bus_group) == group);
  endfunction

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    if (started && rst_ni) begin
      // Property
      assert (!marked || words_of_set);

      // Invariants
      // With those of the environment they make the property inductive, and
      // they are proved with it.
      if (state inside {CommitSwitch, CommitCopy}) assert (loaded);
      if (state == CommitArmed) assert (port_op != StoreOpLoad && result_op != StoreOpLoad);

      // Commit pulses
      assert (swap_pulse == (in_first && cyc == '0));
      assert (cfg_switch == (state == CommitSwitch && cyc == '0));
      if (eng == EngLoadWait) begin
        assert (in_first && cyc >= CycleW'(1) && cyc <= CycleW'(4) && progress == '0);
      end
      if (state == CommitLoad && !first_q) assert (eng != EngLoadWait);
      if (in_first && cyc >= CycleW'(1) && cyc <= CycleW'(4)) assert (eng == EngLoadWait);
      if (in_first && cyc >= CycleW'(5))
        assert (eng == EngLoad || (eng == EngIdle && load_fail_pulse));
      if (in_first && eng == EngLoad) begin
        assert (!load_seen && !load_done_pulse);
        for (int unsigned m = 0; m < Depth; m++) begin
          assert (progress[m] <= ProgressW'(m + 4 < int'(cyc)));
        end
      end
      if (in_first) assert (!load_seen && !load_done_pulse);
      if (in_first && cyc <= CycleW'(4)) assert (port_op != StoreOpLoad);
      if (in_first && cyc <= CycleW'(5)) assert (result_op != StoreOpLoad);

      // Slot states
      if (state inside {CommitLoad, CommitSwitch}) assert (slot == SlotReload);
      if (slot inside {SlotSet0, SlotSet1}) assert (loaded);
      if (cyc > CycMac0) assert (u_track.label_q == slot);
      if (u_track.label_q inside {SlotSet0, SlotSet1}) assert (loaded);
      if (state == CommitLoad && u_track.label_q inside {SlotSet0, SlotSet1}) begin
        assert (in_first && cyc <= CycMac0);
      end
      if (state == CommitSwitch) assert (u_track.label_q == SlotReload);

      // Banks
      if ((loaded && state inside {CommitIdle, CommitCheck, CommitArmed, CommitCopy}) ||
          (state == CommitSwitch && cyc != '0)) begin
        assert (u_track.set_bank_q == active);
      end
      if (state == CommitLoad && loaded) assert (u_track.set_bank_q == old_bank);
      assert (slot_bank == ((in_first && cyc >= CycleW'(1) && cyc <= CycleW'(4)) ? !active : active));
      assert (u_track.read_bank_q == result_bank_bit);
      if (port_op == StoreOpRepair) assert (port_bank_bit == slot_bank);
      if (port_op == StoreOpLoad) assert (port_bank_bit == active);
      if (result_op inside {StoreOpRepair, StoreOpLoad}) begin
        assert (result_bank_bit == ((in_first && cyc >= CycleW'(1) && cyc <= CycleW'(OldLast - 1)) ?
                                    !active : active));
      end
      if (bus_on) begin
        assert (u_track.bus_bank_q == ((in_first && cyc >= CycleW'(1) && cyc <= CycleW'(OldLast)) ?
                                       !active : active));
      end

      // Ring words
      for (int unsigned c = 0; c < Depth; c++) begin
        for (int unsigned q = 0; q < GROUPS; q++) begin
          if (steady) assert (u_track.written_q[c][q] && u_track.bank_q[c][q] == active);
          if (in_first && loaded && c >= int'(cyc) && c <= OldLast) begin
            assert (u_track.written_q[c][q] && u_track.bank_q[c][q] == old_bank);
          end
          if (eng inside {EngLoadWait, EngLoad} && q < int'(progress[mac_of(
                  c
              )]) && !load_in_flight(
                  c, q
              )) begin
            assert (u_track.written_q[c][q] && u_track.bank_q[c][q] == active);
          end
        end
      end
    end
  end
`endif

endmodule
