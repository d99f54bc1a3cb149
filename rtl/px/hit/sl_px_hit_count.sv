// Record counts and lost marks per timestamp of one lane, in a SEC-DED flop array.
module sl_px_hit_count
  import sl_px_pkg::*;
#(
    parameter sl_px_cfg_t CFG = SL_PX_CFG
) (
    input logic clk_i,
    input logic update_i,  // a record of update_slot_i accepted or dropped full
    input logic update_lost_i,  // the record was dropped for a full memory
    input logic [SlotAw-1:0] update_slot_i,
    input logic close_i,  // read and clear close_slot_i into the hold register
    input logic [SlotAw-1:0] close_slot_i,
    input logic clear_i,
    input logic [SlotAw-1:0] clear_slot_i,
    output logic [CountW-1:0] count_o,  // entry of the last close, from the hold register
    output logic lost_o,
    output logic bad_o,  // the held entry has a double error
    output logic update_single_o,
    output logic update_double_o,
    output logic hold_single_o,
    output logic hold_double_o
);

  typedef struct packed {
    logic              lost;
    logic [CountW-1:0] count;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned CodeW = EntryW + sl_prim_pkg::sl_ecc_bits(EntryW);
  localparam logic [CodeW-1:0] ZeroCode = '0;  // the codeword of a zero entry is zero
  localparam logic [CodeW-1:0] Poison = CodeW'(3);  // two flipped bits read as a double error

  logic [1:0] we;
  logic [1:0][SlotAw-1:0] waddr;
  logic [1:0][CodeW-1:0] wdata;
  logic [1:0][SlotAw-1:0] raddr;
  logic [1:0][CodeW-1:0] rdata;
  entry_t old_entry;
  entry_t new_entry;
  logic [CodeW-1:0] new_code;
  logic [CodeW-1:0] hold_q;
  entry_t hold_entry;

  // STORAGE
  // Port 0 is the update, port 1 the clear of a closed or a future slot.
  sl_px_flop_array #(
      .WORDS    (CFG.count_slots),
      .WIDTH    (CodeW),
      .NUM_WRITE(2),
      .NUM_READ (2)
  ) u_array (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // UPDATE
  sl_secded_dec #(
      .DATA_W(EntryW)
  ) u_update_dec (
      .code_i  (rdata[0]),
      .data_o  (old_entry),
      .single_o(update_single_o),
      .double_o(update_double_o)
  );

  always_comb begin
    new_entry = old_entry;
    if (update_lost_i) begin
      new_entry.lost = 1'b1;
    end else begin
      new_entry.count = old_entry.count + 1'b1;
    end
  end

  sl_secded_enc #(
      .DATA_W(EntryW)
  ) u_update_enc (
      .data_i(new_entry),
      .code_o(new_code)
  );

  assign raddr[0] = update_slot_i;
  assign we[0]    = update_i;
  assign waddr[0] = update_slot_i;
  // An entry read with a double error is written back poisoned rather than
  // with a count built on garbage, so its closing still sees the error.
  assign wdata[0] = update_double_o ? new_code ^ Poison : new_code;

  // CLOSE AND CLEAR
  assign raddr[1] = close_slot_i;
  assign we[1]    = close_i || clear_i;
  assign waddr[1] = close_i ? close_slot_i : clear_slot_i;
  assign wdata[1] = ZeroCode;

  // The entry is held encoded, so an upset in the hold register is corrected
  // while the table still reads it.
  always_ff @(posedge clk_i) begin
    if (close_i) begin
      hold_q <= rdata[1];
    end
  end

  sl_secded_dec #(
      .DATA_W(EntryW)
  ) u_hold_dec (
      .code_i  (hold_q),
      .data_o  (hold_entry),
      .single_o(hold_single_o),
      .double_o(hold_double_o)
  );

  // A count lost to a double error is given as zero and marked lost, so the
  // closing pointer can only lag the records and never frees one still needed.
  assign count_o = hold_double_o ? '0 : hold_entry.count;
  assign lost_o  = hold_entry.lost || hold_double_o;
  assign bad_o   = hold_double_o;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_close_or_clear :
  assert property (@(posedge clk_i) !(close_i && clear_i));
  a_update_apart :
  assert property (@(posedge clk_i) update_i && (close_i || clear_i) |-> update_slot_i != waddr[1]);
`endif

endmodule
