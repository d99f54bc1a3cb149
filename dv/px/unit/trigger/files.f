-f rtl/prim/files.f
rtl/macros/fakeram7_64x256.sv
rtl/px/sl_px_pkg.sv
rtl/px/trigger/sl_px_entry_enc.sv
rtl/px/trigger/sl_px_entry_dec.sv
rtl/px/trigger/sl_px_queue_ram.sv
rtl/px/trigger/sl_px_trig_queue.sv
rtl/px/trigger/sl_px_skip_runs.sv
rtl/px/trigger/sl_px_capture.sv
rtl/px/sl_px_trigger.sv
dv/px/unit/trigger/tb_sl_px_trigger.sv
