# Leave capture_live out of the match, so that it is compared through write_entry and the window
# writes instead of by itself while rst_n is low.
[match olm_alloc]
gold-nomatch capture_live

# one partition for the top-level nets and one for the slot tables
[partition olm_alloc]
merge /[^.]*/
merge u_slots.*
