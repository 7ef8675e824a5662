# both diagonal limits in one partition instead of one per bit
[partition olm_wform_bound]
merge /limit_[ry]/
