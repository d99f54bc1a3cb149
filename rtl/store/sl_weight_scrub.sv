// Background scrubber of the weight SRAM with a one-word write-back slot.
module sl_weight_scrub
  import sl_pkg::*;
#(
    localparam int unsigned CodeW = WordW + sl_ecc_bits(WordW)
) (
    input  logic              clk_i,
    input  logic [       2:0] rst_ni,
    input  logic              enable_i,
    input  logic              read_grant_i,
    input  logic              wb_grant_i,
    input  logic              write_grant_i,   // another unit's write granted now
    input  logic [SramAw-1:0] write_addr_i,
    input  logic              stage_write_i,   // write in the address stage
    input  logic [SramAw-1:0] stage_addr_i,
    input  logic              result_valid_i,  // scrub read in the data stage
    input  logic [SramAw-1:0] result_addr_i,
    input  logic              single_i,
    input  logic [ CodeW-1:0] fixed_word_i,
    output logic              read_req_o,
    output logic [SramAw-1:0] read_addr_o,
    output logic              wb_req_o,
    output logic [SramAw-1:0] wb_addr_o,
    output logic [ CodeW-1:0] wb_word_o,
    output logic              post_o,
    output logic              mismatch_o
);

  typedef struct packed {
    logic [SramAw-1:0] pointer;  // next address to read
    logic wb_valid;
    logic [SramAw-1:0] wb_addr;
  } scrub_t;

  scrub_t scrub_q;
  scrub_t scrub_d;
  logic [CodeW-1:0] wb_word_q;
  logic newer_write;

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH($bits(scrub_t))
  ) u_scrub (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{scrub_d}}),
      .q_o       (scrub_q),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // POST A WRITE-BACK
  // A write that reaches the SRAM after the scrub read already holds newer
  // data, so the corrected word is dropped rather than posted over it.
  assign newer_write = (stage_write_i && stage_addr_i == result_addr_i) ||
                       (write_grant_i && write_addr_i == result_addr_i);
  assign post_o = result_valid_i && single_i && !newer_write;

  // REQUESTS
  // Reads stop while a write-back waits and in the cycle of a post. The post
  // rewinds the pointer, so reads issued behind it are squashed and repeated.
  assign read_req_o = enable_i && !scrub_q.wb_valid && !post_o;
  assign read_addr_o = scrub_q.pointer;
  assign wb_req_o = scrub_q.wb_valid;
  assign wb_addr_o = scrub_q.wb_addr;
  assign wb_word_o = wb_word_q;

  // NEXT STATE
  always_comb begin
    scrub_d = scrub_q;
    if (post_o) begin
      scrub_d.pointer = result_addr_i + 1'b1;
    end else if (read_grant_i) begin
      scrub_d.pointer = scrub_q.pointer + 1'b1;
    end
    if (post_o) begin
      scrub_d.wb_valid = 1'b1;
      scrub_d.wb_addr  = result_addr_i;
    end else if (wb_grant_i || (write_grant_i && write_addr_i == scrub_q.wb_addr)) begin
      scrub_d.wb_valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_o) begin
      wb_word_q <= fixed_word_i;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_slot :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) post_o |-> !scrub_q.wb_valid);
  a_read_grant :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) read_grant_i |-> read_req_o);
  a_wb_grant :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) wb_grant_i |-> wb_req_o);
`endif

endmodule
