[tasks]
prove
data
cover

[options]
prove: mode prove
prove: depth 12
data: mode prove
data: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang --no-synthesis-define -D FORMAL olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore_port.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
data: read_slang --no-synthesis-define -D FORMAL -D FV_DATA olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore_port.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
cover: read_slang --no-synthesis-define -D FORMAL -D FV_COVER olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore_port.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
prep -top olm_wstore_fv
async2sync

[files]
rtl/common/olm_pkg.sv
formal/wstore/olm_ram_sp_tag.sv
rtl/wstore/olm_wstore_free.sv
rtl/wstore/olm_wstore_hazard.sv
rtl/wstore/olm_wstore_port.sv
rtl/wstore/olm_wstore.sv
formal/wstore/olm_wstore_hazard_check.sv
formal/wstore/olm_wstore_fv.sv
