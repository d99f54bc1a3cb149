-f rtl/sl_common.f
rtl/timing/sl_slot_count.sv
rtl/frame/sl_frame_out.sv
dv/formal/sl_tmr_reg_fv.sv
dv/formal/sl_strobe_fv.sv
dv/unit/prim/tb_sl_prim.sv
