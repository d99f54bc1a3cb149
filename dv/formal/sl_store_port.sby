[tasks]
grant
repair
scrub

[options]
mode prove

[engines]
abc pdr

[script]
grant: read_slang -D FORMAL -D STORE_GRANT --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_512x8 sl_prim_pkg.sv sl_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv fakeram_256x64.sv fakeram_512x8.sv sl_sram_weight.sv sl_weight_loader.sv sl_weight_scrub.sv sl_weight_store.sv sl_store_port_fv.sv --top sl_store_port_fv
repair: read_slang -D FORMAL -D STORE_REPAIR --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_512x8 sl_prim_pkg.sv sl_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv fakeram_256x64.sv fakeram_512x8.sv sl_sram_weight.sv sl_weight_loader.sv sl_weight_scrub.sv sl_weight_store.sv sl_store_port_fv.sv --top sl_store_port_fv
scrub: read_slang -D FORMAL -D STORE_SCRUB --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_512x8 sl_prim_pkg.sv sl_pkg.sv sl_voter.sv sl_tmr_reg.sv sl_secded_enc.sv sl_secded_dec.sv fakeram_256x64.sv fakeram_512x8.sv sl_sram_weight.sv sl_weight_loader.sv sl_weight_scrub.sv sl_weight_store.sv sl_store_port_fv.sv --top sl_store_port_fv
prep -top sl_store_port_fv
cutpoint -blackbox
async2sync
# Every copy of a triplicated register has the same input here, so merging
# the copies keeps the model exact and lets pdr finish.
flatten
opt_merge

[files]
../../rtl/prim/sl_prim_pkg.sv
../../rtl/sl_pkg.sv
../../rtl/prim/sl_voter.sv
../../rtl/prim/sl_tmr_reg.sv
../../rtl/prim/sl_secded_enc.sv
../../rtl/prim/sl_secded_dec.sv
../../rtl/macros/fakeram_256x64.sv
../../rtl/macros/fakeram_512x8.sv
../../rtl/store/sl_sram_weight.sv
../../rtl/store/sl_weight_loader.sv
../../rtl/store/sl_weight_scrub.sv
../../rtl/sl_weight_store.sv
sl_store_port_fv.sv
