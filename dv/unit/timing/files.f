-f rtl/sl_common.f
rtl/timing/sl_fcmd_decode.sv
rtl/timing/sl_slot_count.sv
rtl/timing/sl_xing_hist.sv
rtl/timing/sl_commit_seq.sv
rtl/sl_timing.sv
dv/unit/timing/tb_sl_timing.sv
