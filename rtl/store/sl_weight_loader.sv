// Sequencer for SRAM init, shadow check, ring load and shadow copy.
module sl_weight_loader
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned MacW = $clog2(CFG.ring_depth),
    localparam int unsigned GroupBits = $clog2(CFG.wgroups),
    localparam int unsigned CodeW = WordW + sl_ecc_bits(WordW)
) (
    input  logic                         clk_i,
    input  logic         [          2:0] rst_ni,
    input  logic                         active_i,            // voted active bank
    input  logic                         swap_i,              // voted swap pulse
    input  logic                         check_i,             // voted check pulse
    input  logic         [     MacW-1:0] mac_cycle_i,         // MAC cycle of a read granted now
    input  logic                         grant_i,
    input  logic                         load_in_flight_i,    // loader read in the port pipeline
    input  sl_store_op_e                 result_op_i,
    input  logic                         result_last_i,
    input  logic                         double_i,
    input  logic         [    CodeW-1:0] fixed_word_i,        // word read, corrected and re-encoded
    output logic                         req_o,
    output sl_store_op_e                 op_o,
    output logic                         we_o,
    output logic         [   SramAw-1:0] addr_o,
    output logic         [GroupBits-1:0] group_o,
    output logic                         last_o,
    output logic         [    CodeW-1:0] wdata_o,
    output logic                         load_live_o,
    output logic                         idle_o,
    output logic                         init_done_o,
    output logic         [          2:0] init_done_copies_o,
    output logic         [          2:0] check_done_o,
    output logic         [          2:0] check_fail_o,
    output logic         [          2:0] load_done_o,
    output logic         [          2:0] load_fail_o,
    output logic         [          2:0] copy_done_o,
    output logic                         mismatch_o
);

  localparam int unsigned MacCycles = CFG.ring_depth;
  localparam int unsigned Groups = CFG.wgroups;
  localparam int unsigned ProgressW = $clog2(CFG.wgroups + 1);  // counts up to Groups
  localparam int unsigned BankWords = CFG.bank_words;
  localparam int unsigned BankAw = SramAw - 1;

  typedef enum logic [2:0] {
    EngInit,
    EngIdle,
    EngCheck,
    EngLoadWait,
    EngLoad,
    EngCopyRead,
    EngCopyWait,
    EngCopyWrite
  } eng_state_e;

  typedef struct packed {
    eng_state_e                          state;
    logic [SramAw-1:0]                   count;     // init address or bank word
    logic [MacCycles-1:0][ProgressW-1:0] progress;  // next group per MAC cycle
  } eng_t;

  typedef struct packed {
    logic check_done;
    logic check_fail;
    logic load_done;
    logic load_fail;
    logic copy_done;
  } pulse_t;

  eng_t eng_q;
  eng_t eng_d;
  eng_t [2:0] eng_copies;
  pulse_t pulse_d;
  pulse_t [2:0] pulse_copies;
  logic eng_mismatch;
  logic pulse_mismatch;

  logic [MacCycles-1:0] cycle_loaded;
  logic all_loaded;
  logic [ProgressW-1:0] next_group;
  logic load_slot;
  logic [BankAw-1:0] load_word;
  logic [BankAw-1:0] count_word;
  logic [CodeW-1:0] copy_word_q;  // shadow copy in transit, held as a codeword

  // STATE
  sl_tmr_reg #(
      .WIDTH      ($bits(eng_t)),
      .RESET_VALUE({EngInit, {($bits(eng_t) - $bits(eng_state_e)) {1'b0}}})
  ) u_eng (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{eng_d}}),
      .q_o       (eng_q),
      .copies_o  (eng_copies),
      .mismatch_o(eng_mismatch)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // The pulses leave as copies, the voted value is unused.
  sl_tmr_reg #(
      .WIDTH($bits(pulse_t))
  ) u_pulse (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{pulse_d}}),
      .q_o       (),
      .copies_o  (pulse_copies),
      .mismatch_o(pulse_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // LOADER PROGRESS
  always_comb begin
    for (int unsigned m = 0; m < MacCycles; m++) begin
      cycle_loaded[m] = eng_q.progress[m] == ProgressW'(Groups);
    end
  end

  assign all_loaded = &cycle_loaded;
  assign next_group = eng_q.progress[mac_cycle_i];
  assign load_slot  = (eng_q.state == EngLoad) || (eng_q.state == EngLoadWait && mac_cycle_i == '0);
  assign load_word  = BankAw'(mac_cycle_i) * BankAw'(Groups) + BankAw'(next_group);
  assign count_word = eng_q.count[BankAw-1:0];

  // PORT REQUEST
  always_comb begin
    req_o = 1'b0;
    op_o = StoreOpNone;
    we_o = 1'b0;
    addr_o = {active_i, count_word};
    wdata_o = copy_word_q;
    unique case (eng_q.state)
      EngInit: begin
        req_o = 1'b1;
        op_o = StoreOpInit;
        we_o = 1'b1;
        addr_o = eng_q.count;
        wdata_o = '0;
      end
      EngCheck: begin
        req_o  = eng_q.count < SramAw'(BankWords);
        op_o   = StoreOpCheck;
        addr_o = {!active_i, count_word};
      end
      EngLoadWait, EngLoad: begin
        req_o  = load_slot && !cycle_loaded[mac_cycle_i];
        op_o   = StoreOpLoad;
        addr_o = {active_i, load_word};
      end
      EngCopyRead: begin
        req_o = 1'b1;
        op_o  = StoreOpCopyRead;
      end
      EngCopyWrite: begin
        req_o  = 1'b1;
        op_o   = StoreOpCopyWrite;
        we_o   = 1'b1;
        addr_o = {!active_i, count_word};
      end
      default: ;
    endcase
  end

  assign group_o = GroupBits'(next_group);
  assign last_o  = eng_q.count == SramAw'(BankWords - 1);

  // NEXT STATE
  always_comb begin
    eng_d   = eng_q;
    pulse_d = '0;
    unique case (eng_q.state)
      EngInit: begin
        if (grant_i) begin
          eng_d.count = eng_q.count + 1'b1;
          if (eng_q.count == '1) begin
            eng_d.state = EngIdle;
          end
        end
      end
      EngIdle: begin
        if (check_i) begin
          eng_d.state = EngCheck;
          eng_d.count = '0;
        end else if (swap_i) begin
          eng_d.state = EngLoadWait;
          eng_d.progress = '0;
        end
      end
      EngCheck: begin
        if (grant_i) begin
          eng_d.count = eng_q.count + 1'b1;
        end
        if (result_op_i == StoreOpCheck) begin
          if (double_i) begin
            pulse_d.check_fail = 1'b1;
            eng_d.state = EngIdle;
          end else if (result_last_i) begin
            pulse_d.check_done = 1'b1;
            eng_d.state = EngIdle;
          end
        end
      end
      EngLoadWait, EngLoad: begin
        if (load_slot) begin
          eng_d.state = EngLoad;
        end
        if (grant_i) begin
          eng_d.progress[mac_cycle_i] = next_group + 1'b1;
        end
        if (result_op_i == StoreOpLoad && double_i) begin
          pulse_d.load_fail = 1'b1;
          eng_d.state = EngIdle;
        end else if (eng_q.state == EngLoad && all_loaded && !load_in_flight_i) begin
          pulse_d.load_done = 1'b1;
          eng_d.state = EngCopyRead;
          eng_d.count = '0;
        end
      end
      EngCopyRead: begin
        if (grant_i) begin
          eng_d.state = EngCopyWait;
        end
      end
      EngCopyWait: begin
        if (result_op_i == StoreOpCopyRead) begin
          eng_d.state = EngCopyWrite;
        end
      end
      EngCopyWrite: begin
        if (grant_i) begin
          if (last_o) begin
            pulse_d.copy_done = 1'b1;
            eng_d.state = EngIdle;
          end else begin
            eng_d.count = eng_q.count + 1'b1;
            eng_d.state = EngCopyRead;
          end
        end
      end
      default: eng_d.state = EngIdle;
    endcase
  end

  // COPY WORD
  // A word with a double error is copied as read, so the shadow keeps the
  // error where the next check will find it.
  always_ff @(posedge clk_i) begin
    if (result_op_i == StoreOpCopyRead) begin
      copy_word_q <= fixed_word_i;
    end
  end

  // STATUS
  assign load_live_o = eng_q.state inside {EngLoadWait, EngLoad};
  assign idle_o = eng_q.state == EngIdle;
  assign init_done_o = eng_q.state != EngInit;

  for (genvar k = 0; k < 3; k++) begin : g_status
    assign init_done_copies_o[k] = eng_copies[k].state != EngInit;
    assign check_done_o[k] = pulse_copies[k].check_done;
    assign check_fail_o[k] = pulse_copies[k].check_fail;
    assign load_done_o[k] = pulse_copies[k].load_done;
    assign load_fail_o[k] = pulse_copies[k].load_fail;
    assign copy_done_o[k] = pulse_copies[k].copy_done;
  end

  assign mismatch_o = eng_mismatch || pulse_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_check_when_idle :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    check_i |-> eng_q.state == EngIdle);
  a_swap_when_idle :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    swap_i |-> eng_q.state == EngIdle);
  a_grant_needs_req :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) grant_i |-> req_o);
  a_init_exclusive :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    eng_q.state == EngInit |-> grant_i);
  a_progress_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    (eng_q.state == EngLoad) |-> (eng_q.progress[mac_cycle_i] <= ProgressW'(Groups)));
`endif

endmodule
