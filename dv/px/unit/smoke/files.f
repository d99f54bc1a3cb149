-f rtl/px/sl_px.f
-f rtl/macros/px_sim.f
dv/px/unit/smoke/tb_sl_px_smoke.sv
