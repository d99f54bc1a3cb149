rtl/norm/sl_norm_decode.sv
rtl/norm/sl_norm_sum.sv
rtl/norm/sl_norm_mult.sv
rtl/norm/sl_norm_clamp.sv
rtl/norm/sl_recip_rom.sv
rtl/sl_unpack_norm.sv
