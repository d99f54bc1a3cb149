-f rtl/sl_common.f
rtl/slow/sl_counters.sv
rtl/slow/sl_weight_window.sv
rtl/slow/sl_regfile.sv
rtl/sl_slow_ctrl.sv
dv/unit/slow/tb_sl_slow.sv
