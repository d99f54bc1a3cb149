-f rtl/sl_common.f
-f rtl/timing/files.f
-f rtl/align/files.f
-f rtl/norm/files.f
-f rtl/mac/files.f
-f rtl/store/files.f
-f rtl/frame/files.f
-f rtl/slow/files.f
rtl/sl_top.sv
