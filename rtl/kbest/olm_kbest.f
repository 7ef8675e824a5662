olm_kbest_pkg.sv
olm_kbest_select.sv
olm_kbest_level.sv
olm_kbest_scale.sv
olm_kbest_llr.sv
olm_kbest.sv
