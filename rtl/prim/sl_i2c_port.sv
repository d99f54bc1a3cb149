// I2C pin synchronizers, spike filters and target of a slow-control block.
module sl_i2c_port
  import sl_prim_pkg::*;
#(
    parameter type reg_req_t = sl_reg_req_t,
    parameter type reg_rsp_t = sl_reg_rsp_t,
    parameter int unsigned STABLE = 24,  // filter cycles a new level must hold
    parameter int unsigned SDA_SKEW = 2,  // SDA filter delay behind SCL, in cycles
    parameter logic [3:0] ADDR_HIGH = 4'b0110  // upper target address bits
) (
    input  logic           clk_i,
    input  logic     [2:0] rst_ni,
    input  logic           rst_vote_ni,
    input  logic           scl_i,
    input  logic           sda_i,
    input  logic     [2:0] addr_i,       // strap pins
    output reg_req_t       req_o,
    input  reg_rsp_t       rsp_i,
    output logic           pull_o,       // pull SDA low
    output logic           mismatch_o
);

  logic [1:0] pins;
  logic scl;
  logic scl_rise;
  logic scl_fall;
  logic sda;
  logic sda_rise;
  logic sda_fall;
  logic [2:0] mismatch;

  // PIN SYNCHRONIZERS
  sl_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_vote_ni),
      .d_i   ({scl_i, sda_i}),
      .q_o   (pins)
  );

  // SPIKE FILTERS
  // SDA is filtered later than SCL. A controller with zero hold time changes
  // SDA together with the SCL fall, and the skew keeps the two synchronizers
  // from turning that into a START or STOP.
  sl_i2c_filter #(
      .STABLE(STABLE),
      .SKEW  (0)
  ) u_scl_filter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .line_i    (pins[1]),
      .level_o   (scl),
      .rise_o    (scl_rise),
      .fall_o    (scl_fall),
      .mismatch_o(mismatch[0])
  );

  sl_i2c_filter #(
      .STABLE(STABLE),
      .SKEW  (SDA_SKEW)
  ) u_sda_filter (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .line_i    (pins[0]),
      .level_o   (sda),
      .rise_o    (sda_rise),
      .fall_o    (sda_fall),
      .mismatch_o(mismatch[1])
  );

  // I2C TARGET
  sl_i2c_target #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .ADDR_HIGH(ADDR_HIGH)
  ) u_target (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .scl_i     (scl),
      .scl_rise_i(scl_rise),
      .scl_fall_i(scl_fall),
      .sda_i     (sda),
      .sda_rise_i(sda_rise),
      .sda_fall_i(sda_fall),
      .addr_i    (addr_i),
      .req_o     (req_o),
      .rsp_i     (rsp_i),
      .pull_o    (pull_o),
      .mismatch_o(mismatch[2])
  );

  assign mismatch_o = |mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (SDA_SKEW >= 1)
    else $error("sl_i2c_port: SDA must be filtered behind SCL");
  end

  a_req_on_scl_edge :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) req_o.valid |-> $past(
      scl_rise || scl_fall
  ));
`endif

endmodule
