// Weight window registers and the request to the weight store.
module sl_weight_window
  import sl_pkg::*;
#(
    parameter type wreq_t = sl_wreq_t,
    parameter type wrsp_t = sl_wrsp_t
) (
    input  logic               clk_i,
    input  logic  [       2:0] rst_ni,
    input  logic               we_i,            // accepted write to a window register
    input  logic  [       3:0] offset_i,        // register offset in the window
    input  logic  [       7:0] wdata_i,
    output logic  [ WordW-1:0] data_o,          // WDATA
    output logic  [SramAw-1:0] addr_o,          // WADDR
    output logic  [       7:0] status_o,        // WSTATUS
    output logic               busy_o,
    output logic               active_write_o,
    output wreq_t              wreq_o,
    input  wrsp_t              wrsp_i,
    output logic               mismatch_o
);

  localparam int unsigned DataBytes = WordW / 8;
  localparam logic [3:0] OffsetAddrLow = 4'(DataBytes);
  localparam logic [3:0] OffsetAddrHigh = 4'(DataBytes + 1);
  localparam logic [3:0] OffsetCmd = 4'(DataBytes + 2);
  localparam logic [7:0] CmdWrite = 8'h01;
  localparam logic [7:0] CmdRead = 8'h02;

  typedef struct packed {
    logic double_err;
    logic single_err;
    logic refused;
    logic done;
    logic busy;
  } wstatus_t;

  typedef struct packed {
    logic [WordW-1:0]  data;
    logic [SramAw-1:0] addr;
    logic              write;   // command of the access in flight
    wstatus_t          status;
  } window_t;

  window_t state_q;
  window_t state_d;

  // NEXT STATE
  // Writes while an access is in flight are dropped, so the request stays
  // stable until the store answers.
  always_comb begin
    state_d = state_q;
    active_write_o = 1'b0;

    if (state_q.status.busy && wrsp_i.done) begin
      state_d.status = '{
          double_err: wrsp_i.double_err,
          single_err: wrsp_i.single_err,
          refused: wrsp_i.refused,
          done: 1'b1,
          busy: 1'b0
      };
      active_write_o = state_q.write && wrsp_i.refused;
      if (!state_q.write && !wrsp_i.refused) begin
        state_d.data = wrsp_i.rdata;
      end
    end

    if (we_i && !state_q.status.busy) begin
      if (offset_i < OffsetAddrLow) begin
        state_d.data[8*offset_i+:8] = wdata_i;
      end else if (offset_i == OffsetAddrLow) begin
        state_d.addr[7:0] = wdata_i;
      end else if (offset_i == OffsetAddrHigh) begin
        state_d.addr[SramAw-1:8] = wdata_i[SramAw-9:0];
      end else if (offset_i == OffsetCmd && wdata_i inside {CmdWrite, CmdRead}) begin
        state_d.write  = wdata_i == CmdWrite;
        state_d.status = '{busy: 1'b1, default: 1'b0};
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the voted value is used.
  sl_tmr_reg #(
      .WIDTH      ($bits(window_t)),
      .RESET_VALUE('0)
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
  assign data_o   = state_q.data;
  assign addr_o   = state_q.addr;
  assign status_o = 8'(state_q.status);
  assign busy_o   = state_q.status.busy;

  always_comb begin
    wreq_o       = '0;
    wreq_o.valid = state_q.status.busy;
    wreq_o.write = state_q.write;
    wreq_o.addr  = state_q.addr;
    wreq_o.wdata = state_q.data;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_done_when_busy :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111) wrsp_i.done |-> wreq_o.valid);
  a_request_stable :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    wreq_o.valid && !wrsp_i.done |=> wreq_o.valid && $stable(
      wreq_o
  ));
  a_one_status :
  assert property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    !(state_q.status.busy && state_q.status.done));
`endif

endmodule
