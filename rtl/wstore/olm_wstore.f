olm_wstore_free.sv
olm_wstore_hazard.sv
olm_wstore.sv
