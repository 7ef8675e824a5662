# the nets at the reciprocal in one partition, and the row tags of the pipeline in another
[partition olm_wform_side]
merge /(u_recip\..*|recip_.*)/
merge /s[0-9]b?_tag/
