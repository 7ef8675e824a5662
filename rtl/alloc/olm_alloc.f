olm_alloc_pkg.sv
olm_alloc_slots.sv
olm_alloc_reader.sv
olm_alloc.sv
