read_slang -F rtl/olm_top.f --top olm_top -D SYNTHESIS
hierarchy -check -top olm_top
proc
opt_clean
tee -o build/elab_check.log check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -top olm_top
