olm_wform_pkg.sv
olm_wform_bound.sv
olm_wform_input.sv
olm_wform_compute.sv
olm_wform_mac.sv
olm_wform_pack.sv
olm_wform_side.sv
olm_wform_power.sv
olm_wform_record.sv
olm_wform_result.sv
olm_wform.sv
