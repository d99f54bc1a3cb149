// I2C target that turns transfers into byte accesses on the register bus.
module sl_i2c_target
  import sl_prim_pkg::*;
#(
    parameter type reg_req_t = sl_reg_req_t,
    parameter type reg_rsp_t = sl_reg_rsp_t,
    parameter logic [3:0] ADDR_HIGH = 4'b0110  // upper target address bits
) (
    input  logic           clk_i,
    input  logic     [2:0] rst_ni,
    input  logic           scl_i,       // filtered level
    input  logic           scl_rise_i,
    input  logic           scl_fall_i,
    input  logic           sda_i,       // filtered level
    input  logic           sda_rise_i,
    input  logic           sda_fall_i,
    input  logic     [2:0] addr_i,      // strap pins
    output reg_req_t       req_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the read data is used, the target acknowledges refused writes too.
    input  reg_rsp_t       rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           pull_o,      // pull SDA low
    output logic           mismatch_o
);

  localparam int unsigned CountW = 4;
  localparam logic [CountW-1:0] AckBit = CountW'(8);  // eight bits seen
  localparam logic [CountW-1:0] AckDone = CountW'(9);  // acknowledge clocked

  typedef enum logic [2:0] {
    StIdle,
    StAddr,
    StPtrHigh,
    StPtrLow,
    StWrite,
    StRead
  } phase_e;

  typedef struct packed {
    phase_e            phase;
    logic [CountW-1:0] count;      // bits of the current byte
    logic [7:0]        shift;
    logic [15:0]       ptr;        // register address
    logic              pull;
    logic              req_valid;
    logic              req_write;
  } target_t;

  localparam target_t TargetReset = '{
      phase: StIdle,
      count: '0,
      shift: '0,
      ptr: '0,
      pull: 1'b0,
      req_valid: 1'b0,
      req_write: 1'b0
  };

  target_t state_q;
  target_t state_d;
  logic start;
  logic stop;
  logic addr_match;

  // BUS CONDITIONS
  assign start = sda_fall_i && scl_i && !scl_fall_i;
  assign stop = sda_rise_i && scl_i && !scl_fall_i;
  assign addr_match = state_q.shift[7:1] == {ADDR_HIGH, addr_i};

  // NEXT STATE
  always_comb begin
    state_d = state_q;

    // Register bus handoff
    if (state_q.req_valid) begin
      state_d.req_valid = 1'b0;
      if (state_q.req_write) begin
        state_d.ptr = state_q.ptr + 1'b1;
      end else begin
        state_d.shift = rsp_i.rdata;
      end
    end

    if (start) begin
      state_d.phase = StAddr;
      state_d.count = '0;
      state_d.pull  = 1'b0;
    end else if (stop) begin
      state_d.phase = StIdle;
      state_d.count = '0;
      state_d.pull  = 1'b0;
    end else if (state_q.phase != StIdle && scl_rise_i) begin
      if (state_q.count < AckBit) begin
        state_d.shift = {state_q.shift[6:0], sda_i};
        state_d.count = state_q.count + 1'b1;
      end else if (state_q.count == AckBit && state_q.phase == StRead) begin
        // Controller acknowledge of a read byte
        state_d.count = AckDone;
        state_d.ptr   = state_q.ptr + 1'b1;
        if (sda_i) begin
          state_d.phase = StIdle;
        end else begin
          state_d.req_valid = 1'b1;
          state_d.req_write = 1'b0;
        end
      end
    end else if (state_q.phase != StIdle && scl_fall_i) begin
      if (state_q.count == AckDone) begin
        state_d.count = '0;
        state_d.pull  = state_q.phase == StRead && !state_q.shift[7];
      end else if (state_q.phase == StRead) begin
        state_d.pull = state_q.count != AckBit && !state_q.shift[7];
      end else if (state_q.count == AckBit) begin
        // Received byte complete
        state_d.count = AckDone;
        state_d.pull  = 1'b1;
        unique case (state_q.phase)
          StAddr: begin
            if (!addr_match) begin
              state_d.phase = StIdle;
              state_d.pull  = 1'b0;
            end else if (state_q.shift[0]) begin
              state_d.phase     = StRead;
              state_d.req_valid = 1'b1;
              state_d.req_write = 1'b0;
            end else begin
              state_d.phase = StPtrHigh;
            end
          end
          StPtrHigh: begin
            state_d.ptr[15:8] = state_q.shift;
            state_d.phase = StPtrLow;
          end
          StPtrLow: begin
            state_d.ptr[7:0] = state_q.shift;
            state_d.phase = StWrite;
          end
          StWrite: begin
            state_d.req_valid = 1'b1;
            state_d.req_write = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      ($bits(target_t)),
      .RESET_VALUE(TargetReset)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       ({3{state_d}}),
      .q_o       (state_q),
      .copies_o  (),
      .mismatch_o(mismatch_o)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUTS
  always_comb begin
    req_o       = '0;
    req_o.valid = state_q.req_valid;
    req_o.write = state_q.req_write;
    req_o.addr  = state_q.ptr;
    req_o.wdata = state_q.shift;
  end

  assign pull_o = state_q.pull;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_pulse :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) req_o.valid |=> !req_o.valid);
  a_phase_known :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    state_q.phase inside {StIdle, StAddr, StPtrHigh, StPtrLow, StWrite, StRead});
  a_count_range :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) state_q.count <= AckDone);
  a_pull_on_scl_low :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    state_d.pull && !state_q.pull |-> scl_fall_i);
  a_no_pull_idle :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    state_q.phase == StIdle |-> !state_q.pull);
`endif

endmodule
