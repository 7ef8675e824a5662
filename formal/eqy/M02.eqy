# Leave run_half, its next value and the read addresses it feeds out of the match, so that they
# are compared only at the masked read address of each H store.
[match olm_gram]
gold-nomatch run_half
gold-nomatch run_half_next
gold-nomatch /.*hram_raddr/
gold-nomatch /g_hram\[.\]\.g_slice\[.\]\.u_hram\.raddr/

# the sequence and the halves in one partition, and the data path by register
[partition olm_gram]
name control half_state
merge /(run|run_.*|half_.*|compute_ptr.*|start|g_hram\[.\]\.g_slice\[.\]\.(hram_re|u_hram\.(re|read_addr|u_box\.(re|raddr))))/
merge /g_hram\[.\]\.g_slice\[.\]\.(hram_we|hram_waddr|u_hram\.(we|waddr|u_box\.(we|waddr)))/
merge /(hram_wdata|g_hram\[.\]\.g_slice\[.\]\.u_hram\.(wdata|u_box\.wdata))/
merge /(hram_rdata|op_col_vec|u_array\.col_vec|g_hram\[.\]\.g_slice\[.\]\.u_hram\.rdata)/
merge /(hold_next|op_capture)/
merge /(hold_row|op_first)/
merge /(op_row_vec|u_array\.row_vec)/
merge /(op_valid|op_tag|u_array\.(in_valid|in_tag))/
merge /(u_norm\.in_.*|u_out\.(wr|dg|done).*|sum_.*|wr_.*|dg_.*|done.*)/
merge /(a|a_valid|rsp|rsp_valid|u_out\.alloc)/
merge /(load_.*|u_load\.(busy|done|hb_req_.*|hb_rsp_.*|req_.*|rsp_count|slot_q|start|wr_.*|hslot)|hb_req_.*|alive|cmd_take|cmd_ready)/

# The control partition keeps run_half apart between reset and the first start, longer than any
# induction depth, so it goes to abc pdr. Every other partition holds registers that are compared
# at each step, and an induction of depth 2 proves them in a fifth of the time of depth 5.
[strategy control]
use sby
engine abc pdr
pin olm_gram.control

[strategy data]
use sby
depth 2
engine smtbmc bitwuzla
pin *
