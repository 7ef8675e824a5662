[tasks]
prove
data
cover
dl_prove
dl_data
dl_cover

[options]
prove: mode prove
prove: depth 12
data: mode prove
data: depth 12
cover: mode cover
cover: depth 24
dl_prove: mode prove
dl_prove: depth 12
dl_data: mode prove
dl_data: depth 12
dl_cover: mode cover
dl_cover: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang --no-synthesis-define -D FORMAL olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
data: read_slang --no-synthesis-define -D FORMAL -D FV_DATA olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
cover: read_slang --no-synthesis-define -D FORMAL -D FV_COVER olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
dl_prove: read_slang --no-synthesis-define -D FORMAL -D FV_DL olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
dl_data: read_slang --no-synthesis-define -D FORMAL -D FV_DL -D FV_DATA olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
dl_cover: read_slang --no-synthesis-define -D FORMAL -D FV_DL -D FV_COVER olm_pkg.sv olm_ram_sp_tag.sv olm_wstore_free.sv olm_wstore_hazard.sv olm_wstore.sv olm_wstore_hazard_check.sv olm_wstore_fv.sv --top olm_wstore_fv
prep -top olm_wstore_fv
async2sync

[files]
rtl/common/olm_pkg.sv
formal/wstore/olm_ram_sp_tag.sv
rtl/wstore/olm_wstore_free.sv
rtl/wstore/olm_wstore_hazard.sv
rtl/wstore/olm_wstore.sv
formal/wstore/olm_wstore_hazard_check.sv
formal/wstore/olm_wstore_fv.sv
