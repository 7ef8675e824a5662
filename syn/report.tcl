source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report $::env(REPORTS_DIR)/olm_timing_wc.rpt

# worst setup slack at the slow corner, worst hold slack at the fast one
report_checks -path_delay max -scenes WC -format slack_only -digits 1 > $report
report_checks -path_delay min -scenes BC -format slack_only -digits 1 >> $report
report_tns -max -digits 1 >> $report

# worst path to each register bus or port, with its logic depth
proc bus_name {pin} {
  regsub {(\[[0-9]+\])*(\$[^/]*)?(/[^/]*)?$} [get_full_name $pin] {} name
  return $name
}

set worst {}
set paths [find_timing_paths -path_delay max -scenes WC -group_path_count 2000 \
             -endpoint_path_count 1]
foreach path_end $paths {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  if {[dict exists $worst [bus_name $end]] || [dict size $worst] >= 20} {
    continue
  }

  # the start and end registers are not counted
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {![get_property $pin is_port]} {
      lappend cells [get_full_name [$pin instance]]
    }
  }
  set depth [llength [lsort -unique $cells]]
  foreach pin [list $start $end] {
    if {![get_property $pin is_port]} {
      incr depth -1
    }
  }

  dict set worst [bus_name $end] [format "%8.1f %4d  %s -> %s" \
    [get_property $path_end slack] $depth [get_full_name $start] [get_full_name $end]]
}
set file [open $report a]
puts $file "\n   slack depth  start -> end"
puts $file [join [dict values $worst] "\n"]
close $file

# worst paths in full
report_checks -path_delay max -scenes WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 >> $report
