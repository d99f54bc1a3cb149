// Each checker takes whole ports and reads a few fields of them.
/* verilator lint_off UNUSEDSIGNAL */

// FAST COMMANDS
module sl_cover_fcmd
  import sl_pkg::*;
(
    input logic           clk_i,
    input logic           decode_i,
    input sl_cmd_e        cmd_o,
    input logic           corrected_o,
    input logic           detected_o,
    input logic    [15:0] near_code     // bits 15:4 are the reserved codewords
);

  c_fcmd_idle :
  cover property (@(posedge clk_i) decode_i && near_code[0]);
  c_fcmd_orbit_start :
  cover property (@(posedge clk_i) decode_i && cmd_o == CmdOrbitStart);
  c_fcmd_link_reset :
  cover property (@(posedge clk_i) decode_i && cmd_o == CmdLinkReset);
  c_fcmd_counter_reset :
  cover property (@(posedge clk_i) decode_i && cmd_o == CmdCounterReset);
  c_fcmd_reserved :
  cover property (@(posedge clk_i) decode_i && |near_code[15:4]);
  c_fcmd_corrected :
  cover property (@(posedge clk_i) corrected_o);
  c_fcmd_detected :
  cover property (@(posedge clk_i) detected_o);

endmodule

// ORBIT
module sl_cover_timing
  import sl_pkg::*;
(
    input logic          clk_i,
    input logic    [2:0] rst_ni,
    input sl_evt_t       evt_o
);

  c_orbit_error :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) evt_o[EvOrbitError]);

endmodule

// LANE LOCK
module sl_cover_lock
  import sl_pkg::*;
(
    input logic                  clk_i,
    input logic            [2:0] rst_ni,
    input sl_lane_status_t       status_o,
    input logic                  lock_loss_o
);

  c_lane_lock :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $rose(status_o.locked));
  c_lane_lock_loss :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) lock_loss_o);
  c_lane_refused :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) $rose(status_o.refused));

endmodule

// RING REPAIR
module sl_cover_store
  import sl_pkg::*;
(
    input logic          clk_i,
    input logic    [2:0] rst_ni,
    input sl_evt_t       evt_o
);

  c_ring_repair :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) evt_o[EvRingRepair]);

endmodule

// SCRUBBER
module sl_cover_scrub (
    input logic       clk_i,
    input logic [2:0] rst_ni,
    input logic       wb_req_o,
    input logic       wb_grant_i
);

  c_scrub_write_back :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) wb_req_o && wb_grant_i);

endmodule

// COMMIT
module sl_cover_commit
  import sl_pkg::*;
(
    input logic                clk_i,
    input logic          [2:0] rst_ni,
    input sl_store_cmd_t       store_cmd_o,
    input logic          [2:0] cfg_switch_o
);

  c_commit_window :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) store_cmd_o.swap[0]);
  c_commit_x0 :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) cfg_switch_o[0]);

endmodule

module sl_cover_regfile (
    input logic       clk_i,
    input logic [2:0] rst_ni,
    input logic       commit_we,
    input logic       commit_ok
);

  c_commit_refused :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) commit_we && !commit_ok);

endmodule

// OUTPUT STAGE
module sl_cover_frame_out
  import sl_pkg::*;
(
    input logic       clk_i,
    input logic [2:0] rst_ni,
    input logic       send,
    input logic       out_warm,
    input logic       use_entry,
    input logic       entry_ok,
    input logic       ecc_o
);

  c_dline_single :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) ecc_o);
  c_stamp_after_warmup :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111)
    send && !out_warm && !(use_entry && entry_ok));

endmodule

// I2C
module sl_cover_i2c
  import sl_pkg::*;
(
    input logic              clk_i,
    input logic        [2:0] rst_ni,
    input sl_reg_req_t       req_o
);

  c_i2c_write :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) req_o.valid && req_o.write);
  c_i2c_read :
  cover property (@(posedge clk_i) disable iff (rst_ni != 3'b111) req_o.valid && !req_o.write);

endmodule

// COVERAGE FILE OF THE TOP-LEVEL HARNESS
// The C++ harness never writes the coverage database, so the model writes it
// from a final block, to the file named by +verilator+coverage+file+.
module sl_cover_write;
  final $c("vlSymsp->_vm_contextp__->coveragep()->write();");
endmodule

bind sl_fcmd_decode sl_cover_fcmd u_cover (.*);
bind sl_timing sl_cover_timing u_cover (.*);
bind sl_align_lock sl_cover_lock u_cover (.*);
bind sl_weight_store sl_cover_store u_cover (.*);
bind sl_weight_scrub sl_cover_scrub u_cover (.*);
bind sl_commit_seq sl_cover_commit u_cover (.*);
bind sl_regfile sl_cover_regfile u_cover (.*);
bind sl_frame_out sl_cover_frame_out u_cover (.*);
bind sl_i2c_target sl_cover_i2c u_cover (.*);
bind sl_top sl_cover_write u_cover_write ();

/* verilator lint_on UNUSEDSIGNAL */
