olm_apply_pkg.sv
olm_apply_tree.sv
olm_apply_scale_lane.sv
olm_apply_scale.sv
olm_apply_wbuf_store.sv
olm_apply_wbuf.sv
olm_apply_track.sv
olm_apply_tag.sv
olm_apply_fifo_out.sv
