olm_wstore_free.sv
olm_wstore_hazard.sv
olm_wstore_port.sv
olm_wstore.sv
olm_wstore_dl_switch.sv
olm_wstore_dl.sv
