[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL olm_pkg.sv olm_ram_pkg.sv olm_fifo.sv olm_ram_1r1w.sv olm_seed_pkg.sv olm_normalize_seed.sv olm_recip.sv olm_inv_pkg.sv olm_inv_prog_pkg.sv olm_inv_lane.sv olm_inv_coef.sv olm_inv_pivot.sv olm_inv_dp.sv olm_inv_out.sv olm_inv.sv olm_inv_fv.sv --top olm_inv_fv
hierarchy -top olm_inv_fv
proc -norom
prep -top olm_inv_fv
flatten
memory_map
opt_clean
async2sync
stat

[files]
rtl/common/olm_pkg.sv
rtl/common/olm_ram_pkg.sv
rtl/common/olm_fifo.sv
rtl/common/olm_ram_1r1w.sv
rtl/common/olm_seed_pkg.sv
rtl/common/olm_normalize_seed.sv
rtl/common/olm_recip.sv
rtl/inv/olm_inv_pkg.sv
rtl/inv/olm_inv_prog_pkg.sv
rtl/inv/olm_inv_lane.sv
rtl/inv/olm_inv_coef.sv
rtl/inv/olm_inv_pivot.sv
rtl/inv/olm_inv_dp.sv
rtl/inv/olm_inv_out.sv
rtl/inv/olm_inv.sv
formal/inv/olm_inv_fv.sv
