current_design sl_px_top

set clk_period 3125
create_clock -name core_clock -period $clk_period [get_ports clk]

# The drain, fast-command and marker inputs come from flops clocked by the
# core clock. The I2C pins are asynchronous and enter through synchronizers.
set sync_inputs [list bx_marker fcmd* hit_valid* hit_data* i2c_addr*]
set_input_delay -max [expr $clk_period * 0.3] -clock core_clock [get_ports $sync_inputs]
set_input_delay -min 0 -clock core_clock [get_ports $sync_inputs]
set_input_delay -max [expr $clk_period * 0.3] -clock core_clock [get_ports {scl_i sda_i rst_n}]
set_input_delay -min 0 -clock core_clock [get_ports {scl_i sda_i rst_n}]
set_output_delay -max [expr $clk_period * 0.3] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]
