// Proof harness: a slot marked with a weight set uses only ring words of that set.
module sl_commit_sets_fv
  import sl_pkg::*;
#(
    parameter int unsigned GROUPS = SL_CFG.wgroups
) (
    input logic clk_i,
    input logic rst_ni,
    input logic bx_marker_i,
    input sl_cmd_e cmd_i,
    input logic commit_req_i,
    input sl_tcfg_t tcfg_shadow_i,
    input sl_repair_t repair_i,
    input logic [GroupW-1:0] watch_group_i,
    input logic [CycleW-1:0] watch_cyc_i
);

  localparam logic [GroupW-1:0] LastGroup = GroupW'(GROUPS - 1);
  localparam logic [CycleW-1:0] LastCyc = CycleW'(SL_CFG.slot_cycles - 1);

  logic [CycleW-1:0] cyc;
  logic run;
  sl_slot_e slot;
  logic cfg_switch;
  logic active_bank;
  logic bus_valid;
  logic [GroupW-1:0] bus_group;
  logic bus_bank;

  /* verilator lint_off PINCONNECTEMPTY */
  sl_commit_env_fv #(
      .GROUPS(GROUPS)
  ) u_env (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bx_marker_i  (bx_marker_i),
      .cmd_i        (cmd_i),
      .commit_req_i (commit_req_i),
      .tcfg_shadow_i(tcfg_shadow_i),
      .repair_i     (repair_i),
      .cyc_o        (cyc),
      .run_o        (run),
      .boundary_o   (),
      .bx_o         (),
      .bx_next_o    (),
      .orbit_error_o(),
      .tcfg_o       (),
      .slot_o       (slot),
      .cfg_switch_o (cfg_switch),
      .commit_o     (),
      .pending_o    (),
      .active_bank_o(active_bank),
      .init_done_o  (),
      .bus_valid_o  (bus_valid),
      .bus_group_o  (bus_group),
      .bus_bank_o   (bus_bank)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RING WORD PROVENANCE
  // Each ring word is abstracted to the SRAM bank it was read from, and one
  // word is followed: that of group watch_group_i at the ring head in
  // crossing cycle watch_cyc_i. Both are free constants, so the proof covers
  // every word of every ring. The rings rotate once per crossing, so a word
  // written in a crossing cycle is at the head again in that cycle.
  logic watch_load;
  logic word_written_q;
  logic word_bank_q;
  logic used_written;
  logic used_bank;

  assign watch_load = bus_valid && bus_group == watch_group_i && cyc == watch_cyc_i;
  assign used_written = watch_load || word_written_q;
  assign used_bank = watch_load ? bus_bank : word_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_written_q <= 1'b0;
      word_bank_q    <= 1'b0;
    end else if (watch_load) begin
      word_written_q <= 1'b1;
      word_bank_q    <= bus_bank;
    end
  end

  // SET OF THE SLOT
  // A set lives in the bank that was active at its switch pulse. The MAC
  // array takes the slot state of a MAC slot in its cycle 0 (crossing cycle 7).
  logic set_bank_q;
  sl_slot_e label_q;
  sl_slot_e label;
  logic marked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_bank_q <= 1'b0;
      label_q    <= SlotUnloaded;
    end else begin
      if (cfg_switch) begin
        set_bank_q <= active_bank;
      end
      if (cyc == CycMac0) begin
        label_q <= slot;
      end
    end
  end

  assign label  = (cyc == CycMac0) ? slot : label_q;
  assign marked = run && label inside {SlotSet0, SlotSet1};

  // ASSERTIONS
`ifdef FORMAL
  logic init_done = 1'b0;
  logic [GroupW-1:0] watch_group_q;
  logic [CycleW-1:0] watch_cyc_q;

  always_ff @(posedge clk_i) begin
    init_done <= 1'b1;
    watch_group_q <= watch_group_i;
    watch_cyc_q <= watch_cyc_i;
    if (!init_done) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
    assume (watch_group_i <= LastGroup && watch_cyc_i <= LastCyc);
    if (init_done) assume (watch_group_i == watch_group_q && watch_cyc_i == watch_cyc_q);
    if (init_done && rst_ni && marked && cyc == watch_cyc_i) begin
      assert (used_written && used_bank == set_bank_q);
    end
  end
`endif

endmodule
