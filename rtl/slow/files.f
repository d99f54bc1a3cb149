rtl/slow/sl_i2c_filter.sv
rtl/slow/sl_i2c_target.sv
rtl/slow/sl_counters.sv
rtl/slow/sl_weight_window.sv
rtl/slow/sl_regfile.sv
rtl/sl_slow_ctrl.sv
