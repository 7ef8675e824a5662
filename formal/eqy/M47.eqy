# Leave rd_answer out of the match, so that it is compared through rd_entry and rd_data instead of
# by itself while rst_n is low.
[match olm_alloc]
gold-nomatch rd_answer

# one partition for the top-level nets and one for the slot tables
[partition olm_alloc]
merge /[^.]*/
merge u_slots.*
