olm_inv_pkg.sv
olm_inv_prog_pkg.sv
olm_inv_lane.sv
olm_inv_coef.sv
olm_inv_pivot.sv
olm_inv_dp.sv
olm_inv_out.sv
olm_inv.sv
