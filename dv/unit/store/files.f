-f rtl/sl_common.f
-f rtl/macros/sim.f
-f rtl/store/files.f
dv/unit/store/tb_sl_store.sv
