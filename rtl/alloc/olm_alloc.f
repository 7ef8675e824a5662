olm_alloc.sv
