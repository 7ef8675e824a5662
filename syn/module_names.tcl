# Slang names a module after its first instance (olm_cmul3$olm_gram.u_array.g_ant[0].u_cmul).
# Each module is renamed to its source name, numbered from 1 when the source module is
# elaborated with more than one parameter set, so that timing models can name it as a cell.
set count {}
foreach module [lsort [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]] {
  if {![regexp {^([^$]+)\$} $module -> source]} {
    continue
  }
  dict incr count $source
  set name $source
  if {[dict get $count $source] > 1} {
    append name _[expr {[dict get $count $source] - 1}]
  }
  yosys chtype -map $module $name
  yosys rename $module $name
}

# hardened blocks of this top stay as empty cells, filled by their abstracts in layout
if {[info exists ::env(OLM_BLOCK_NAMES)]} {
  foreach block $::env(OLM_BLOCK_NAMES) {
    if {[llength [tee -q -s result.string select -list-mod $block]] == 0} {
      error "no module $block to harden in $::env(DESIGN_NAME)"
    }
    yosys blackbox $block
    # no cost of its own when the flow weighs which modules to keep
    yosys setattr -mod -set gate_cost_equivalent 0 =$block
  }
}
