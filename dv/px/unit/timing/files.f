-f rtl/prim/files.f
rtl/px/sl_px_pkg.sv
rtl/px/timing/sl_px_fcmd_decode.sv
rtl/px/timing/sl_px_slot_count.sv
rtl/px/timing/sl_px_run_cfg.sv
rtl/px/timing/sl_px_label_hist.sv
rtl/px/sl_px_timing.sv
dv/px/unit/timing/tb_sl_px_timing.sv
