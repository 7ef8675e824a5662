# Leave rd_answer out of the match, so that it is compared through rd_entry and rd_data instead of
# by itself while rst_n is low.
[match olm_alloc]
gold-nomatch rd_answer

# the read answer in one partition, and the nets at each black box in one partition per box
[partition olm_alloc]
merge /rd_.*/
merge /(u_ce_reader\..*|ce_rsp)/
merge /(u_ul_reader\..*|ul_rsp)/
merge /(u_dl_reader\..*|dl_rsp)/
merge /u_window\..*/
merge /window_.*/
merge /ram_.*/
