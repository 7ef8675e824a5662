# Eight columns of five macros, one column for each slice of 256 bits, whose five rows share
# write data and a read mux. The columns stand back to back in pairs, so that every pin faces
# a channel of its own for the write fanout, the read mux and the ports. The rows between the
# backs of a pair hold the repeaters that placement puts over the macros, which could not be
# legalized within the flow's displacement limit when the macro placer packed the macros.
set column_x {31.104 81.648 159.936 210.48 288.768 339.312 417.6 468.144}
set column_orient {R0 MY}
set first_y 21.6
set pitch_y 88.56

foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  if {![regexp {g_slice\\?\[([0-9]+)\\?\].*g_row\\?\[([0-9]+)\\?\]} [$inst getName] -> slice row]} {
    error "no slice and row in macro [$inst getName]"
  }
  place_macro -macro_name [$inst getName] \
    -location [list [lindex $column_x $slice] [expr {$first_y + $row * $pitch_y}]] \
    -orientation [lindex $column_orient [expr {$slice % 2}]]
}
