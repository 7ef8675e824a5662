olm_dlapply_array.sv
olm_dlapply_fifo.sv
olm_dlapply.sv
