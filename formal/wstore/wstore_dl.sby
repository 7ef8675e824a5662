[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --no-synthesis-define -D FORMAL olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_port.sv olm_wstore_dl_switch.sv olm_wstore_dl.sv olm_wstore_dl_fv.sv --top olm_wstore_dl_fv
cover: read_slang --no-synthesis-define -D FORMAL -D FV_COVER olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_port.sv olm_wstore_dl_switch.sv olm_wstore_dl.sv olm_wstore_dl_fv.sv --top olm_wstore_dl_fv
prep -top olm_wstore_dl_fv
async2sync

[files]
rtl/common/olm_pkg.sv
formal/wstore/olm_ram_sp_tag.sv
rtl/wstore/olm_wstore_free.sv
rtl/wstore/olm_wstore_port.sv
rtl/wstore/olm_wstore_dl_switch.sv
rtl/wstore/olm_wstore_dl.sv
formal/wstore/olm_wstore_dl_fv.sv
