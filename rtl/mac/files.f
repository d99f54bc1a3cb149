rtl/mac/sl_weight_ring.sv
rtl/mac/sl_mac_lane.sv
rtl/mac/sl_mac_tree.sv
rtl/mac/sl_act_buffer.sv
rtl/mac/sl_conv_requant.sv
rtl/sl_mac_array.sv
