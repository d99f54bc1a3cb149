rtl/slow/sl_counters.sv
rtl/slow/sl_weight_window.sv
rtl/slow/sl_regfile.sv
rtl/sl_slow_ctrl.sv
