-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
rtl/px/readout/sl_px_group_scan.sv
rtl/px/readout/sl_px_out_fifo.sv
rtl/px/readout/sl_px_read_seq.sv
rtl/px/sl_px_readout.sv
dv/px/unit/readout/tb_sl_px_readout.sv
