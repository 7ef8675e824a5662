olm_regs.sv
