[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL olm_kbest_select.sv olm_kbest_select_fv.sv --top olm_kbest_select_fv
hierarchy -top olm_kbest_select_fv
proc
prep -top olm_kbest_select_fv
flatten
opt_clean
async2sync
stat

[files]
rtl/kbest/olm_kbest_select.sv
formal/kbest/olm_kbest_select_fv.sv
