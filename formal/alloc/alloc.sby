[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS olm_pkg.sv olm_ram_pkg.sv olm_ram_1r1w.sv olm_alloc_pkg.sv olm_alloc_slots.sv olm_alloc_reader.sv olm_alloc.sv olm_alloc_reset_check.sv olm_alloc_fv.sv --top olm_alloc_fv
hierarchy -top olm_alloc_fv
proc -norom
prep -top olm_alloc_fv
flatten
memory_map
opt_clean
async2sync
stat

[files]
rtl/common/olm_pkg.sv
rtl/common/olm_ram_pkg.sv
rtl/common/olm_ram_1r1w.sv
rtl/alloc/olm_alloc_pkg.sv
rtl/alloc/olm_alloc_slots.sv
rtl/alloc/olm_alloc_reader.sv
rtl/alloc/olm_alloc.sv
formal/alloc/olm_alloc_reset_check.sv
formal/alloc/olm_alloc_fv.sv
