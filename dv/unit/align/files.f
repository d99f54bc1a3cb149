-f rtl/sl_common.f
rtl/align/sl_sync_search.sv
rtl/align/sl_align_lock.sv
rtl/align/sl_align_lane.sv
rtl/sl_link_align.sv
dv/unit/align/tb_sl_align.sv
