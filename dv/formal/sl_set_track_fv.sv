// Weight-set tracker of the commit checks: the bank behind every ring word and the set of the running slot.
module sl_set_track_fv
  import sl_pkg::*;
#(
    parameter sl_cfg_t CFG = SL_CFG,
    localparam int unsigned GroupBits = $clog2(CFG.wgroups)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic     [   CycleW-1:0] cyc_i,
    input  logic                     run_i,
    input  sl_slot_e                 slot_i,         // voted
    input  logic                     cfg_switch_i,   // voted
    input  logic                     active_bank_i,  // voted
    input  logic                     bus_valid_i,    // voted
    input  logic     [GroupBits-1:0] bus_group_i,    // voted
    input  logic                     port_bank_i,    // bank bit of the address in the port register
    output logic                     bus_bank_o,     // bank of the word on the bus
    output logic                     set_bank_o,     // bank of the set in use
    output sl_slot_e                 label_o,        // slot state of the running MAC slot
    output logic                     marked_o,       // the running slot names a set
    output logic                     words_of_set_o  // every ring word at the head is of that set
);

  localparam int unsigned Depth = CFG.ring_depth;
  localparam int unsigned Groups = CFG.wgroups;

  // BANK OF THE BUS WORD
  // The word reaches the bus two cycles after its address, through the data
  // stage and the bus register.
  logic read_bank_q;
  logic bus_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bank_q <= 1'b0;
      bus_bank_q  <= 1'b0;
    end else begin
      read_bank_q <= port_bank_i;
      bus_bank_q  <= read_bank_q;
    end
  end

  assign bus_bank_o = bus_bank_q;

  // RING WORD PROVENANCE
  // Every ring word is reduced to the SRAM bank it was read from, indexed by
  // the crossing cycle in which it is at the ring head. The rings turn once
  // per crossing, so a word written in a crossing cycle is at the head again
  // in that cycle.
  logic [Depth-1:0][Groups-1:0] written_q;
  logic [Depth-1:0][Groups-1:0] bank_q;
  logic bus_load;

  assign bus_load = run_i && bus_valid_i && int'(bus_group_i) < Groups;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      bank_q <= '0;
    end else if (bus_load) begin
      written_q[cyc_i][bus_group_i] <= 1'b1;
      bank_q[cyc_i][bus_group_i] <= bus_bank_q;
    end
  end

  // SET OF THE SLOT
  // A set lives in the bank that was active at its switch pulse. The MAC
  // array takes the slot state of a MAC slot in its cycle 0.
  logic set_bank_q;
  sl_slot_e label_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_bank_q <= 1'b0;
      label_q <= SlotUnloaded;
    end else begin
      if (cfg_switch_i) begin
        set_bank_q <= active_bank_i;
      end
      if (cyc_i == CycMac0) begin
        label_q <= slot_i;
      end
    end
  end

  assign set_bank_o = set_bank_q;
  assign label_o = (cyc_i == CycMac0) ? slot_i : label_q;
  assign marked_o = run_i && label_o inside {SlotSet0, SlotSet1};

  always_comb begin
    words_of_set_o = 1'b1;
    for (int unsigned q = 0; q < Groups; q++) begin
      if (bus_load && bus_group_i == GroupBits'(q)) begin
        words_of_set_o &= bus_bank_q == set_bank_q;
      end else begin
        words_of_set_o &= written_q[cyc_i][q] && bank_q[cyc_i][q] == set_bank_q;
      end
    end
  end

endmodule
