# one partition per group of like-named signals instead of one per bit, with the record queue apart
# from the root stage so that its state stays out of the partition of the mutated line
[partition olm_kbest]
merge /queue_q|u_scale\..*|wr_.*/
merge /entry|root_.*|g_level.*|level_.*/
merge /bprod.*/
merge /grid.*/
merge /qprod.*/
merge /qsum.*/
merge /llr_.*|u_llr\..*/
merge /out_.*/
merge /mod_in|rec_.*|est_.*/
merge /valid_q|index_q|layers_q|mod_q/
