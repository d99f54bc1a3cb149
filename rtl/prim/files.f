rtl/prim/sl_prim_pkg.sv
rtl/prim/sl_voter.sv
rtl/prim/sl_tmr_reg.sv
rtl/prim/sl_error_reg.sv
rtl/prim/sl_release_mask.sv
rtl/prim/sl_secded_enc.sv
rtl/prim/sl_secded_dec.sv
rtl/prim/sl_ram_flop.sv
rtl/prim/sl_rst_sync.sv
rtl/prim/sl_rst_gen.sv
rtl/prim/sl_sync.sv
rtl/prim/sl_csa_tree.sv
rtl/prim/sl_crc8.sv
rtl/prim/sl_fcmd_vote.sv
rtl/prim/sl_slot_phase.sv
rtl/prim/sl_i2c_filter.sv
rtl/prim/sl_i2c_target.sv
rtl/prim/sl_i2c_port.sv
