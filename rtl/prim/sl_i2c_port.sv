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

  // Chain fields of the line vote
  localparam int unsigned SclLevel = 3;
  localparam int unsigned SclNext = 2;
  localparam int unsigned SdaLevel = 1;
  localparam int unsigned SdaNext = 0;

  logic [2:0][3:0] lines;  // per chain: level and next level of both lines
  logic [3:0] voted;
  logic [2:0][1:0] filter_mismatch;
  logic target_mismatch;
  logic scl;
  logic scl_rise;
  logic scl_fall;
  logic sda;
  logic sda_rise;
  logic sda_fall;

  // PIN CHAINS
  // Each line goes through three synchronizers and three spike filters. A
  // flip in one chain during an edge moves only that chain's filtered edge,
  // so the voted SCL and SDA keep their order and the SDA skew still holds.
  for (genvar k = 0; k < 3; k++) begin : g_chain
    logic [1:0] pins;
    logic scl_level;
    logic scl_up;
    logic scl_down;
    logic sda_level;
    logic sda_up;
    logic sda_down;

    sl_sync #(
        .WIDTH      (2),
        .RESET_VALUE(2'b11)
    ) u_sync (
        .clk_i (clk_i),
        .rst_ni(rst_vote_ni),
        .d_i   ({scl_i, sda_i}),
        .q_o   (pins)
    );

    // SDA is filtered later than SCL. A controller with zero hold time
    // changes SDA together with the SCL fall, and the skew keeps the two
    // synchronizers from turning that into a START or STOP.
    sl_i2c_filter #(
        .STABLE(STABLE),
        .SKEW  (0)
    ) u_scl_filter (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .line_i    (pins[1]),
        .level_o   (scl_level),
        .rise_o    (scl_up),
        .fall_o    (scl_down),
        .mismatch_o(filter_mismatch[k][0])
    );

    sl_i2c_filter #(
        .STABLE(STABLE),
        .SKEW  (SDA_SKEW)
    ) u_sda_filter (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .line_i    (pins[0]),
        .level_o   (sda_level),
        .rise_o    (sda_up),
        .fall_o    (sda_down),
        .mismatch_o(filter_mismatch[k][1])
    );

    always_comb begin
      lines[k] = '0;
      lines[k][SclLevel] = scl_level;
      lines[k][SclNext] = scl_up || (scl_level && !scl_down);
      lines[k][SdaLevel] = sda_level;
      lines[k][SdaNext] = sda_up || (sda_level && !sda_down);
    end
  end

  // LINE VOTE
  // The edges come from the voted level and voted next level, so they agree
  // with the level even when the chains resolve an edge in different cycles.
  // The chains differ for a cycle at edges of the pins, so their disagreement
  // is not an upset.
  /* verilator lint_off PINCONNECTEMPTY */
  sl_voter #(
      .WIDTH(4)
  ) u_vote (
      .in_i      (lines),
      .out_o     (voted),
      .mismatch_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign scl = voted[SclLevel];
  assign scl_rise = voted[SclNext] && !voted[SclLevel];
  assign scl_fall = !voted[SclNext] && voted[SclLevel];
  assign sda = voted[SdaLevel];
  assign sda_rise = voted[SdaNext] && !voted[SdaLevel];
  assign sda_fall = !voted[SdaNext] && voted[SdaLevel];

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
      .mismatch_o(target_mismatch)
  );

  assign mismatch_o = |filter_mismatch || target_mismatch;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (SDA_SKEW >= 1)
    else $error("sl_i2c_port: SDA must be filtered behind SCL");
  end

  a_scl_edge_level :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    (scl_rise |=> scl) and (scl_fall |=> !scl));
  a_sda_edge_level :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    (sda_rise |=> sda) and (sda_fall |=> !sda));
  a_req_on_scl_edge :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) req_o.valid |-> $past(
      scl_rise || scl_fall
  ));
`endif

endmodule
