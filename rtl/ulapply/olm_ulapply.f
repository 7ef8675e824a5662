-F ../apply/olm_apply.f
olm_ulapply_tree.sv
olm_ulapply_array.sv
olm_ulapply_scale.sv
olm_ulapply_wbuf.sv
olm_ulapply_fifo.sv
olm_ulapply.sv
