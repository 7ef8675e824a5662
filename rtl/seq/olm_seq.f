olm_seq_pkg.sv
olm_seq_ucode.sv
olm_seq_issue.sv
olm_seq_rob.sv
olm_seq_desc.sv
olm_seq_lane.sv
olm_seq_dispatch.sv
olm_seq.sv
