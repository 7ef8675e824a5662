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
