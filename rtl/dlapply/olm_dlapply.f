olm_dlapply_array.sv
olm_dlapply_fifo.sv
olm_dlapply_delay.sv
olm_dlapply_occ.sv
olm_dlapply_wbuf.sv
olm_dlapply.sv
