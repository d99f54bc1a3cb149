// Simulation checks of the commit proofs, bound into sl_top for the top-level tests.
module sl_commit_sva_fv
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned GroupBits = $clog2(CFG.wgroups)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CycleW-1:0] cyc_i,
    input logic run_i,
    input sl_slot_e [2:0] slot_i,
    input logic [2:0] cfg_switch_i,
    input sl_commit_e commit_i,
    input logic [2:0] pending_i,
    input sl_store_sts_t store_sts_i,
    input logic [2:0] bus_valid_i,
    input logic [2:0][GroupBits-1:0] bus_group_i,
    input logic port_bank_i,  // bank bit of the address in the port register
    input logic repair_grant_i
);

  localparam int unsigned Groups = CFG.wgroups;
  localparam int unsigned BankWords = CFG.bank_words;
  localparam int unsigned SlotCycles = CFG.slot_cycles;
  localparam int unsigned BusyMax = BankWords + 4 + (Groups + 1) * SlotCycles + 4 * BankWords + 8;
  localparam int unsigned BusyW = 16;

  function automatic logic majority(input logic [2:0] copies);
    return (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  endfunction

  logic pending;
  logic init_done;
  logic active_bank;
  logic cfg_switch;
  logic bus_valid;
  logic [GroupBits-1:0] bus_group;
  sl_slot_e slot;

  assign pending = majority(pending_i);
  assign init_done = majority(store_sts_i.init_done);
  assign active_bank = majority(store_sts_i.active_bank);
  assign cfg_switch = majority(cfg_switch_i);
  assign bus_valid = majority(bus_valid_i);
  assign bus_group = (bus_group_i[0] == bus_group_i[1]) ? bus_group_i[0] : bus_group_i[2];
  assign slot = (slot_i[0] == slot_i[1]) ? slot_i[0] : slot_i[2];

  // BUSY CYCLES
  // Each ring repair granted during the commit may cost the loader one slot.
  logic [BusyW-1:0] busy_q;
  logic [BusyW-1:0] repairs_q;
  logic busy_step;

  assign busy_step = pending && init_done && commit_i != CommitArmed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      repairs_q <= '0;
    end else if (!pending) begin
      busy_q <= '0;
      repairs_q <= '0;
    end else begin
      if (busy_step && busy_q != '1) begin
        busy_q <= busy_q + 1'b1;
      end
      if (busy_step && repair_grant_i && repairs_q != '1) begin
        repairs_q <= repairs_q + 1'b1;
      end
    end
  end

  // WEIGHT SETS
  sl_slot_e label;
  logic marked;
  logic words_of_set;

  /* verilator lint_off PINCONNECTEMPTY */
  sl_set_track_fv #(
      .CFG(CFG)
  ) u_track (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cyc_i         (cyc_i),
      .run_i         (run_i),
      .slot_i        (slot),
      .cfg_switch_i  (cfg_switch),
      .active_bank_i (active_bank),
      .bus_valid_i   (bus_valid),
      .bus_group_i   (bus_group),
      .port_bank_i   (port_bank_i),
      .bus_bank_o    (),
      .set_bank_o    (),
      .label_o       (label),
      .marked_o      (marked),
      .words_of_set_o(words_of_set)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ASSERTIONS
  a_commit_busy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q <= BusyW'(BusyMax) + BusyW'(SlotCycles) * repairs_q);
  a_set_words :
  assert property (@(posedge clk_i) disable iff (!rst_ni) marked |-> words_of_set)
  else $error("ring word of another set in a %s slot, crossing cycle %0d", label.name(), cyc_i);

endmodule

bind sl_top sl_commit_sva_fv #(
    .CFG(CFG)
) u_commit_sva (
    .clk_i         (clk),
    .rst_ni        (rst_vote_n),
    .cyc_i         (u_timing.cyc),
    .run_i         (u_timing.run),
    .slot_i        (slot),
    .cfg_switch_i  (cfg_switch),
    .commit_i      (commit_state),
    .pending_i     (pending),
    .store_sts_i   (store_sts),
    .bus_valid_i   (wbus.valid),
    .bus_group_i   (wbus.group),
    .port_bank_i   (u_store.port_q.addr[SramAw-1]),
    .repair_grant_i(u_store.grant_repair)
);
