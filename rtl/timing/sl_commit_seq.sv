// Configuration commit sequencing, active timing configuration and slot state.
module sl_commit_seq
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG
) (
    input  logic                       clk_i,
    input  logic          [       2:0] rst_ni,
    input  logic          [       2:0] commit_req_i,
    // The bank select is read by slow control only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  sl_store_sts_t              store_sts_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [       2:0] pointuse_done_i,
    input  sl_tcfg_t                   tcfg_shadow_i,
    input  logic          [CycleW-1:0] cyc_i,
    input  logic                       boundary_i,       // last cycle of a running crossing
    input  logic          [   BxW-1:0] bx_next_i,
    input  logic                       orbit_error_i,
    output sl_tcfg_t      [       2:0] tcfg_o,
    output sl_tcfg_t                   tcfg_voted_o,
    output sl_slot_e      [       2:0] slot_o,
    output logic          [       2:0] cfg_switch_o,
    output sl_store_cmd_t              store_cmd_o,
    output sl_commit_e                 commit_o,
    output logic          [       2:0] pending_o,
    output logic          [       1:0] commit_err_o,
    output logic                       loaded_o,
    output logic                       set_id_o,
    output logic                       mismatch_o
);

  localparam sl_tcfg_t TcfgReset = '{
      latency: LatencyW'(16),
      align: AlignW'(8),
      orbit_len: BxW'(3564)
  };
  localparam logic [AlignW-1:0] SinceMax = '1;

  typedef struct packed {
    sl_commit_e        state;
    logic              check_started;
    logic              load_seen;
    logic              copy_seen;
    logic              point_seen;
    logic              switched;       // timing configuration switched in this commit
    logic [AlignW-1:0] since;          // crossings since the switch, saturating
    logic              loaded;
    logic              set_id;
    sl_slot_e          slot;
  } commit_t;

  typedef struct packed {
    logic check;
    logic swap;
    logic cfg_switch;
    logic [1:0] err;
  } pulse_t;

  function automatic logic majority(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  logic [2:0][$bits(commit_t)-1:0] commit_copies;
  logic [2:0][$bits(pulse_t)-1:0] pulse_copies;
  logic [2:0][$bits(sl_tcfg_t)-1:0] tcfg_copies;
  commit_t commit_q;
  commit_t commit_d;
  logic commit_mismatch;
  sl_tcfg_t tcfg_q;
  sl_tcfg_t tcfg_d;
  logic tcfg_mismatch;
  pulse_t pulse_q;
  pulse_t pulse_d;
  logic pulse_mismatch;

  logic request;
  logic init_done;
  logic check_done;
  logic check_fail;
  logic load_done;
  logic load_fail;
  logic copy_done;
  logic pointuse_done;
  logic [BxW-1:0] window_bx;
  logic window_start;
  logic tcfg_switch;
  logic [AlignW-1:0] since_next;
  logic load_ready;
  logic first_new;

  // VOTED INPUTS
  assign request = majority(commit_req_i);
  assign init_done = majority(store_sts_i.init_done);
  assign check_done = majority(store_sts_i.check_done);
  assign check_fail = majority(store_sts_i.check_fail);
  assign load_done = majority(store_sts_i.load_done);
  assign load_fail = majority(store_sts_i.load_fail);
  assign copy_done = majority(store_sts_i.copy_done);
  assign pointuse_done = majority(pointuse_done_i);

  // WINDOW AND SWITCH CONDITIONS
  assign window_bx = tcfg_q.orbit_len - BxW'(CFG.reload_window) + BxW'(tcfg_q.align);
  assign window_start = boundary_i && commit_q.state == CommitArmed &&
      (bx_next_i == window_bx || orbit_error_i);

  assign tcfg_switch = boundary_i && bx_next_i == '0 &&
      ((commit_q.state == CommitLoad && !commit_q.switched && !load_fail) || window_start);

  always_comb begin
    since_next = commit_q.since;
    if (tcfg_switch) begin
      since_next = '0;
    end else if (boundary_i && commit_q.switched && commit_q.since != SinceMax) begin
      since_next = commit_q.since + 1'b1;
    end
  end

  // The crossing x_0 must begin with the loader done, and its read sender
  // crossing must lie at or after the switch boundary.
  assign load_ready = commit_q.load_seen || load_done;
  assign first_new  = boundary_i && commit_q.switched && load_ready && since_next >= tcfg_q.align;

  // COMMIT STATE
  always_comb begin
    commit_d = commit_q;
    pulse_d  = '0;
    tcfg_d   = tcfg_q;

    case (commit_q.state)
      CommitIdle: begin
        if (request) begin
          commit_d.state = CommitCheck;
          commit_d.check_started = init_done;
          commit_d.load_seen = 1'b0;
          commit_d.copy_seen = 1'b0;
          commit_d.point_seen = 1'b0;
          commit_d.switched = 1'b0;
          pulse_d.check = init_done;
        end
      end
      CommitCheck: begin
        // A commit taken during the SRAM initialization is held here, because
        // the store ignores a check until its zero words are written.
        if (!commit_q.check_started) begin
          commit_d.check_started = init_done;
          pulse_d.check = init_done;
        end else if (check_fail) begin
          commit_d.state = CommitIdle;
          pulse_d.err[0] = 1'b1;
        end else if (check_done) begin
          commit_d.state = CommitArmed;
        end
      end
      CommitArmed: begin
        if (window_start) begin
          commit_d.state = CommitLoad;
          pulse_d.swap   = 1'b1;
        end
      end
      CommitLoad: begin
        if (load_fail) begin
          commit_d.state  = CommitIdle;
          commit_d.loaded = 1'b0;
          pulse_d.err[1]  = 1'b1;
        end else if (first_new) begin
          commit_d.state = CommitSwitch;
          commit_d.loaded = 1'b1;
          commit_d.set_id = !commit_q.set_id;
          pulse_d.cfg_switch = 1'b1;
        end
        if (load_done) begin
          commit_d.load_seen = 1'b1;
        end
      end
      CommitSwitch: begin
        if (boundary_i) begin
          commit_d.state = CommitCopy;
        end
      end
      CommitCopy: begin
        if ((commit_q.copy_seen || copy_done) && (commit_q.point_seen || pointuse_done)) begin
          commit_d.state = CommitIdle;
        end
      end
      default: begin
        commit_d.state = CommitIdle;
      end
    endcase

    // The copy can only follow the load, and the frame read in x_0 leaves
    // the frame builder after the switch.
    if (copy_done && commit_q.state inside {CommitLoad, CommitSwitch, CommitCopy}) begin
      commit_d.copy_seen = 1'b1;
    end
    if (pointuse_done && commit_q.state inside {CommitSwitch, CommitCopy}) begin
      commit_d.point_seen = 1'b1;
    end

    if (tcfg_switch) begin
      tcfg_d = tcfg_shadow_i;
      commit_d.switched = 1'b1;
    end
    commit_d.since = since_next;

    // SLOT OF THE NEXT CROSSING
    if (boundary_i) begin
      if (commit_d.state inside {CommitLoad, CommitSwitch}) begin
        commit_d.slot = SlotReload;
      end else if (!commit_d.loaded) begin
        commit_d.slot = SlotUnloaded;
      end else begin
        commit_d.slot = commit_d.set_id ? SlotSet1 : SlotSet0;
      end
    end
  end

  sl_tmr_reg #(
      .WIDTH($bits(commit_t))
  ) u_commit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: commit_d}),
      .q_o       (commit_q),
      .copies_o  (commit_copies),
      .mismatch_o(commit_mismatch)
  );

  sl_tmr_reg #(
      .WIDTH      ($bits(sl_tcfg_t)),
      .RESET_VALUE(TcfgReset)
  ) u_tcfg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: tcfg_d}),
      .q_o       (tcfg_q),
      .copies_o  (tcfg_copies),
      .mismatch_o(tcfg_mismatch)
  );

  sl_tmr_reg #(
      .WIDTH($bits(pulse_t))
  ) u_pulse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ('{default: pulse_d}),
      .q_o       (pulse_q),
      .copies_o  (pulse_copies),
      .mismatch_o(pulse_mismatch)
  );

  // OUTPUTS
  for (genvar k = 0; k < 3; k++) begin : g_copy
    // Only the fields that other units see per copy are read from the copies.
    /* verilator lint_off UNUSEDSIGNAL */
    commit_t commit_k;
    pulse_t  pulse_k;
    /* verilator lint_on UNUSEDSIGNAL */

    assign commit_k = commit_t'(commit_copies[k]);
    assign pulse_k = pulse_t'(pulse_copies[k]);
    assign tcfg_o[k] = sl_tcfg_t'(tcfg_copies[k]);
    assign slot_o[k] = commit_k.slot;
    assign pending_o[k] = commit_k.state != CommitIdle;
    assign cfg_switch_o[k] = pulse_k.cfg_switch;
    assign store_cmd_o.check[k] = pulse_k.check;
    assign store_cmd_o.swap[k] = pulse_k.swap;
  end

  assign tcfg_voted_o = tcfg_q;
  assign commit_o = commit_q.state;
  assign commit_err_o = pulse_q.err;
  assign loaded_o = commit_q.loaded;
  assign set_id_o = commit_q.set_id;
  assign mismatch_o = commit_mismatch || tcfg_mismatch || pulse_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_state_legal :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    commit_q.state inside {CommitIdle, CommitCheck, CommitArmed, CommitLoad, CommitSwitch,
                           CommitCopy});
  a_swap_c0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    pulse_q.swap |-> cyc_i == '0 && commit_q.state == CommitLoad);
  a_switch_c0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    pulse_q.cfg_switch |-> cyc_i == '0 && commit_q.state == CommitSwitch);
  a_swap_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) pulse_q.swap |=> !pulse_q.swap);
  a_switch_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    pulse_q.cfg_switch |=> !pulse_q.cfg_switch);
  a_check_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    pulse_q.check |-> commit_q.state == CommitCheck);
  a_check_after_init :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) pulse_q.check |-> $past(
      init_done
  ));
  a_switch_after_tcfg :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    commit_q.state == CommitSwitch |-> commit_q.switched && commit_q.load_seen);
  a_tcfg_at_c0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $changed(
      tcfg_q
  ) |-> cyc_i == '0);
  a_slot_at_c0 :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $changed(
      commit_q.slot
  ) |-> cyc_i == '0);
  a_pending_ends :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    commit_q.state != CommitIdle ##1 commit_q.state == CommitIdle |->
      $past(
      commit_q.state
  ) inside {CommitCheck, CommitLoad, CommitCopy});
  a_switch_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    pulse_q.cfg_switch |-> commit_q.slot == SlotReload && commit_q.loaded);
  a_one_error :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) !(&pulse_q.err));

  // Armed wait
  // The boundary that starts the window is checked while still armed,
  // against the N active then, because an orbit error loads the new N on
  // the edge that ends the armed state.
  logic [BxW:0] armed_crossings_q;

  always_ff @(posedge clk_i) begin
    if (rst_ni != 3'b111 || commit_q.state != CommitArmed) begin
      armed_crossings_q <= '0;
    end else if (boundary_i) begin
      armed_crossings_q <= armed_crossings_q + 1'b1;
    end
  end

  a_armed_wait :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    commit_q.state == CommitArmed && boundary_i |->
      armed_crossings_q < {1'b0, tcfg_q.orbit_len});
`endif

endmodule
