// Proof harness: a taken commit ends within a fixed number of cycles outside its armed wait.
module sl_commit_bound_fv
  import sl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic bx_marker_i,
    input sl_cmd_e cmd_i,
    input logic commit_req_i,
    input sl_tcfg_t tcfg_shadow_i
);

  localparam int unsigned Groups = SL_CFG.wgroups;
  localparam int unsigned Words = SL_CFG.bank_words;
  localparam int unsigned SlotCycles = SL_CFG.slot_cycles;
  // The check reads, a crossing to reach MAC cycle 0, the load slots, four
  // cycles per copied word, and the pulse and port latencies. At this size
  // the copy ends long after the frame read in x_0 has left.
  localparam int unsigned BusyMax = Words + 4 + (Groups + 1) * SlotCycles + 4 * Words + 8;
  localparam int unsigned BusyW = $clog2(BusyMax + 2);
  localparam int unsigned PhaseW = 12;

  logic [CycleW-1:0] cyc;
  logic run;
  logic boundary;
  logic [BxW-1:0] bx;
  logic [BxW-1:0] bx_next;
  logic orbit_error;
  sl_tcfg_t tcfg;
  logic cfg_switch;
  sl_commit_e state;
  logic pending;
  logic init_done;

  /* verilator lint_off PINCONNECTEMPTY */
  sl_commit_env_fv u_env (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bx_marker_i  (bx_marker_i),
      .cmd_i        (cmd_i),
      .commit_req_i (commit_req_i),
      .tcfg_shadow_i(tcfg_shadow_i),
      .repair_i     ('0),
      .cyc_o        (cyc),
      .run_o        (run),
      .boundary_o   (boundary),
      .bx_o         (bx),
      .bx_next_o    (bx_next),
      .orbit_error_o(orbit_error),
      .tcfg_o       (tcfg),
      .slot_o       (),
      .cfg_switch_o (cfg_switch),
      .commit_o     (state),
      .pending_o    (pending),
      .active_bank_o(),
      .init_done_o  (init_done),
      .bus_valid_o  (),
      .bus_group_o  (),
      .port_bank_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BUSY CYCLES
  // Cycles of a pending commit outside the armed state, from INIT_DONE on.
  // No ring repair is requested, because each repair takes a port cycle
  // from the check, the loader or the copy.
  logic [BusyW-1:0] busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (!pending) begin
      busy_q <= '0;
    end else if (init_done && state != CommitArmed && busy_q <= BusyW'(BusyMax)) begin
      busy_q <= busy_q + 1'b1;
    end
  end

  // ARMED WAIT
  // The window BX lies below N, and from any BX below N the counter reaches
  // it within N crossings unless an orbit error starts the window earlier.
  logic [BxW-1:0] window_bx;
  logic [BxW-1:0] bx_step;

  assign window_bx = tcfg.orbit_len - BxW'(SL_CFG.reload_window) + BxW'(tcfg.align);
  assign bx_step   = (bx == tcfg.orbit_len - 1'b1) ? '0 : bx + 1'b1;

  // PHASE CLOCKS
  // Cycles and crossings from the window start, and the crossings at which
  // the configuration switched and x_0 began, for the invariants below.
  logic [PhaseW-1:0] xw_cycles_q;
  logic [PhaseW-1:0] xw_crossings_q;
  logic [PhaseW-1:0] switch_crossing_q;
  logic [PhaseW-1:0] x0_crossing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xw_cycles_q <= '0;
      xw_crossings_q <= '0;
    end else if (!(state inside {CommitLoad, CommitSwitch, CommitCopy})) begin
      xw_cycles_q <= '0;
      xw_crossings_q <= '0;
    end else begin
      if (xw_cycles_q != '1) xw_cycles_q <= xw_cycles_q + 1'b1;
      if (boundary && xw_crossings_q != '1) xw_crossings_q <= xw_crossings_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_crossing_q <= '0;
      x0_crossing_q <= '0;
    end else begin
      if (u_env.u_commit.tcfg_switch) begin
        switch_crossing_q <= (state == CommitArmed) ? '0 : xw_crossings_q + 1'b1;
      end
      if (cfg_switch) begin
        x0_crossing_q <= xw_crossings_q;
      end
    end
  end

  // ASSERTIONS
`ifdef FORMAL
  localparam logic [3:0] EngInit = 4'd0;
  localparam logic [3:0] EngIdle = 4'd1;
  localparam logic [3:0] EngCheck = 4'd2;
  localparam logic [3:0] EngLoadWait = 4'd3;
  localparam logic [3:0] EngLoad = 4'd4;
  localparam logic [3:0] EngCopyRead = 4'd5;
  localparam logic [3:0] EngCopyWait = 4'd6;
  localparam logic [3:0] EngCopyWrite = 4'd7;

  logic started = 1'b0;
  logic armed_q = 1'b0;
  sl_tcfg_t armed_tcfg_q;

  // Sequencer, loader and port state
  logic cmt_check_started;
  logic cmt_load_seen;
  logic cmt_copy_seen;
  logic cmt_point_seen;
  logic cmt_switched;
  logic [AlignW-1:0] cmt_since;
  logic cpulse_check;
  logic cpulse_swap;
  logic lpulse_check_done;
  logic lpulse_check_fail;
  logic lpulse_load_done;
  logic lpulse_load_fail;
  logic lpulse_copy_done;
  logic [3:0] eng;
  logic [SramAw-1:0] count;
  sl_store_op_e pop;
  sl_store_op_e rop;
  logic plast;
  logic rlast;

  assign cmt_check_started = u_env.u_commit.commit_q.check_started;
  assign cmt_load_seen = u_env.u_commit.commit_q.load_seen;
  assign cmt_copy_seen = u_env.u_commit.commit_q.copy_seen;
  assign cmt_point_seen = u_env.u_commit.commit_q.point_seen;
  assign cmt_switched = u_env.u_commit.commit_q.switched;
  assign cmt_since = u_env.u_commit.commit_q.since;
  assign cpulse_check = u_env.u_commit.pulse_q.check;
  assign cpulse_swap = u_env.u_commit.pulse_q.swap;
  assign lpulse_check_done = u_env.u_store.u_loader.pulse_copies[0].check_done;
  assign lpulse_check_fail = u_env.u_store.u_loader.pulse_copies[0].check_fail;
  assign lpulse_load_done = u_env.u_store.u_loader.pulse_copies[0].load_done;
  assign lpulse_load_fail = u_env.u_store.u_loader.pulse_copies[0].load_fail;
  assign lpulse_copy_done = u_env.u_store.u_loader.pulse_copies[0].copy_done;
  assign eng = 4'(u_env.u_store.u_loader.eng_q.state);
  assign count = u_env.u_store.u_loader.eng_q.count;
  assign pop = u_env.u_store.port_q.op;
  assign rop = u_env.u_store.result_q.op;
  assign plast = u_env.u_store.port_q.last;
  assign rlast = u_env.u_store.result_q.last;

  // Loader progress
  // The loader fills the MAC cycles in turn, one word per cycle, and a copied
  // word takes four cycles.
  logic [PhaseW-1:0] words;
  logic load_even;
  logic load_full;
  logic [1:0] copy_step;

  always_comb begin
    words = '0;
    load_even = 1'b1;
    load_full = 1'b1;
    for (int unsigned m = 0; m < SL_CFG.ring_depth; m++) begin
      words += PhaseW'(u_env.u_store.u_loader.eng_q.progress[m]);
      load_even &= u_env.u_store.u_loader.eng_q.progress[m] ==
          u_env.u_store.u_loader.eng_q.progress[SL_CFG.ring_depth-1] +
          GroupW'(4'(m) < 4'(u_env.u_store.grant_mac));
      load_full &= u_env.u_store.u_loader.eng_q.progress[m] == GroupW'(Groups);
    end
  end

  always_comb begin
    if (eng == EngCopyRead) copy_step = 2'd0;
    else if (eng == EngCopyWait) copy_step = (pop == StoreOpCopyRead) ? 2'd1 : 2'd2;
    else copy_step = 2'd3;
  end

  always_ff @(posedge clk_i) begin
    started <= 1'b1;
    armed_q <= state == CommitArmed;
    armed_tcfg_q <= tcfg;
    if (!started) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end

    // Bound and armed wait
    if (started && rst_ni) begin
      assert (busy_q <= BusyW'(BusyMax));
      assert (bx < tcfg.orbit_len && window_bx < tcfg.orbit_len);
      if (boundary && !orbit_error) assert (bx_next == bx_step);
      if (armed_q && state == CommitArmed) assert (tcfg == armed_tcfg_q);
      if (boundary && state == CommitArmed && (bx_next == window_bx || orbit_error)) begin
        assert (u_env.u_commit.commit_d.state == CommitLoad);
      end
    end

    // Invariants
    // With those of the environment they make the bound provable by induction,
    // and they are proved with it.
    if (started && rst_ni) begin
      assert (tcfg.orbit_len >= BxW'(SL_CFG.min_orbit) && tcfg.align >= AlignW'(1));
      assert (u_env.u_store.repair_valid_q == '0);
      assert (!u_env.u_store.repair_req);
      if (state inside {CommitCheck, CommitArmed}) begin
        assert (!cmt_switched && !cmt_load_seen && !cmt_copy_seen && !cmt_point_seen);
      end
      if (state == CommitLoad) assert (!cmt_point_seen && !cmt_copy_seen);
      if (state == CommitLoad && eng inside {EngIdle, EngLoadWait, EngLoad})
        assert (!cmt_load_seen);

      // Port pipeline
      if (eng == EngCheck) begin
        if (pop == StoreOpCheck) assert (plast == (count == SramAw'(Words)) && count >= 1);
        if (rop == StoreOpCheck) assert (count >= 2 && (!rlast || pop != StoreOpCheck));
        if (count >= 1 && count < SramAw'(Words)) assert (pop == StoreOpCheck && !plast);
        if (count == SramAw'(Words))
          assert ((pop == StoreOpCheck && plast) || (rop == StoreOpCheck && rlast));
        assert (!(pop inside {StoreOpLoad, StoreOpCopyRead, StoreOpCopyWrite}));
        assert (!(rop inside {StoreOpLoad, StoreOpCopyRead, StoreOpCopyWrite}));
      end
      if (eng inside {EngLoadWait, EngLoad}) begin
        assert (!(pop inside {StoreOpCheck, StoreOpCopyRead, StoreOpCopyWrite}));
        assert (!(rop inside {StoreOpCheck, StoreOpCopyRead, StoreOpCopyWrite}));
      end
      if (eng == EngLoadWait) assert (pop != StoreOpLoad && rop != StoreOpLoad);
      if (eng == EngLoad && words < PhaseW'(Words) && words >= 1) assert (pop == StoreOpLoad);
      if (eng == EngLoad && words == PhaseW'(Words))
        assert (pop == StoreOpLoad || rop == StoreOpLoad || xw_cycles_q == PhaseW'(Words + 6));
      if (eng == EngCopyRead) begin
        assert (pop != StoreOpCopyRead && rop != StoreOpCopyRead && !(pop inside {StoreOpCheck, StoreOpLoad}));
        assert (rop != StoreOpCheck && rop != StoreOpLoad);
      end
      if (eng == EngCopyWait) assert ((pop == StoreOpCopyRead) != (rop == StoreOpCopyRead));
      if (eng == EngCopyWrite) begin
        assert (pop != StoreOpCopyRead && rop != StoreOpCopyRead && !(pop inside {StoreOpCheck, StoreOpLoad}));
        assert (!(rop inside {StoreOpCheck, StoreOpLoad}));
      end
      if (eng == EngIdle && pending) begin
        assert (!(rop inside {StoreOpLoad, StoreOpCopyRead}) || lpulse_load_fail || !(state inside {CommitLoad}));
      end
      if (lpulse_load_done) assert (count == '0);
      if (eng == EngInit) assert (busy_q == '0);
      if (state == CommitCheck && !cmt_check_started) assert (busy_q == '0);
      if (eng == EngCheck) begin
        assert (state == CommitCheck && cmt_check_started);
        assert (count <= SramAw'(Words));
        assert (busy_q <= BusyW'(count) + BusyW'((count == SramAw'(Words)) ? 4 : 2));
      end
      if (state == CommitCheck && cmt_check_started && eng == EngIdle) begin
        assert ((cpulse_check && busy_q <= BusyW'(2)) ||
                ((lpulse_check_done || lpulse_check_fail) && busy_q <= BusyW'(Words + 4)));
      end
      if (state == CommitArmed) begin
        assert (xw_cycles_q == '0 && xw_crossings_q == '0);
        assert (eng == EngIdle && !cpulse_check && !cpulse_swap && busy_q <= BusyW'(Words + 5));
        assert (!lpulse_check_done && !lpulse_check_fail && !lpulse_load_done && !lpulse_load_fail && !lpulse_copy_done);
      end
      if (state == CommitLoad && eng == EngIdle) begin
        assert ((cpulse_swap && busy_q <= BusyW'(Words + 6) && xw_cycles_q == '0) || lpulse_load_fail);
      end
      if (state inside {CommitLoad, CommitSwitch, CommitCopy}) begin
        assert (busy_q <= BusyW'(Words + 5) + BusyW'(xw_cycles_q));
      end
      if (eng == EngLoadWait) begin
        assert (state == CommitLoad && words == '0 && xw_cycles_q >= PhaseW'(1) && xw_cycles_q <= PhaseW'(4));
      end
      if (eng == EngLoad) begin
        assert (state == CommitLoad && !cmt_load_seen && words <= PhaseW'(Words));
        assert (xw_cycles_q >= PhaseW'(4) + words && xw_cycles_q <= PhaseW'(6) + words);
        if (words < PhaseW'(Words)) assert (xw_cycles_q == PhaseW'(4) + words && load_even);
        if (words == PhaseW'(Words)) assert (load_full);
      end
      if (eng inside {EngCopyRead, EngCopyWait, EngCopyWrite}) begin
        assert (state inside {CommitLoad, CommitSwitch, CommitCopy});
        assert (cmt_load_seen || lpulse_load_done);
        assert (count < SramAw'(Words));
        assert (xw_cycles_q >= PhaseW'(Words + 7) + PhaseW'(4) * PhaseW'(count) + PhaseW'(copy_step));
        assert (xw_cycles_q <= PhaseW'(Words + 7) + PhaseW'(4) * PhaseW'(count) + PhaseW'(copy_step));
      end
      if (state inside {CommitSwitch, CommitCopy}) assert (cmt_switched && cmt_load_seen);
      if (state == CommitSwitch || (state == CommitCopy && !cmt_point_seen)) begin
        assert (eng inside {EngCopyRead, EngCopyWait, EngCopyWrite});
      end
      if (state inside {CommitLoad, CommitSwitch, CommitCopy}) begin
        assert (xw_cycles_q == PhaseW'(SlotCycles) * xw_crossings_q + PhaseW'(cyc));
        assert (run && xw_cycles_q <= PhaseW'(5 * Words + 12) &&
                xw_crossings_q <= PhaseW'((5 * Words + 12) / SlotCycles));
      end
      if (state == CommitLoad && !cmt_switched) begin
        assert (13'(bx) == 13'(window_bx) + 13'(xw_crossings_q));
        assert (xw_crossings_q <= PhaseW'(SL_CFG.reload_window - 1) - PhaseW'(tcfg.align));
      end
      if (state inside {CommitLoad, CommitSwitch, CommitCopy} && cmt_switched) begin
        assert (switch_crossing_q <= PhaseW'(SL_CFG.reload_window - 1));
        assert (switch_crossing_q <= xw_crossings_q);
        assert (cmt_since == ((xw_crossings_q - switch_crossing_q >= PhaseW'(15)) ? 4'd15 :
                              4'(xw_crossings_q - switch_crossing_q)));
      end
      if (state == CommitLoad) assert (xw_crossings_q <= PhaseW'(SL_CFG.reload_window + 15));
      if (state == CommitLoad && cmt_switched && cmt_since >= tcfg.align && cmt_load_seen) begin
        assert (xw_crossings_q <= PhaseW'((Words + 8) / SlotCycles));
      end
      if (state == CommitLoad && cmt_switched && cmt_since >= tcfg.align && !cmt_load_seen) begin
        assert (xw_cycles_q <= PhaseW'(Words + 8));
      end
      if (state == CommitSwitch) begin
        assert (xw_crossings_q <= PhaseW'(SL_CFG.reload_window + 15));
        assert (u_env.switch_q == 3'd5 || (cyc == '0 && cfg_switch));
        if (!(cyc == '0 && cfg_switch)) assert (x0_crossing_q == xw_crossings_q);
      end
      if (state == CommitCopy && !cmt_point_seen) begin
        assert (u_env.switch_q >= 3'd2 ||
                (u_env.switch_q == 3'd1 && cyc >= 4'd1 && cyc <= 4'd8) ||
                (u_env.switch_q == 3'd1 && cyc == 4'd9 && u_env.pointuse_q));
        assert (x0_crossing_q <= PhaseW'(SL_CFG.reload_window + 15));
        assert (xw_crossings_q == x0_crossing_q + PhaseW'((cyc == '0 ? 3'd6 : 3'd5) - u_env.switch_q));
      end
    end
  end
`endif

endmodule
