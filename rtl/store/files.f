rtl/store/sl_sram_weight.sv
rtl/store/sl_weight_loader.sv
rtl/store/sl_weight_scrub.sv
rtl/sl_weight_store.sv
