rtl/align/sl_sync_search.sv
rtl/align/sl_align_lock.sv
rtl/align/sl_align_lane.sv
rtl/sl_link_align.sv
