# Leave capture_live out of the match, so that it is compared through write_entry and the window
# writes instead of by itself while rst_n is low.
[match olm_alloc]
gold-nomatch capture_live

# the copy in one partition, and the nets at each black box in one partition per box
[partition olm_alloc]
merge /(copy|write)_.*/
merge /(u_ce_reader\..*|ce_rsp)/
merge /(u_ul_reader\..*|ul_rsp)/
merge /(u_dl_reader\..*|dl_rsp)/
merge /u_window\..*/
merge /window_.*/
merge /ram_.*/
