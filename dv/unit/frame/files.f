-f rtl/sl_common.f
rtl/frame/sl_requant.sv
rtl/frame/sl_l1_distance.sv
rtl/frame/sl_frame_pack.sv
rtl/frame/sl_delay_line.sv
rtl/frame/sl_frame_out.sv
rtl/sl_frame_builder.sv
dv/unit/frame/tb_sl_frame.sv
