set netlist $::env(RESULTS_DIR)/1_2_yosys.v
set sdc $::env(RESULTS_DIR)/1_synth.sdc
set models $::env(OBJECTS_DIR)/models
set report $::env(REPORTS_DIR)/olm_timing_wc.rpt
file mkdir $models
close [open $report w]

# clear and preset arcs, as in every step of the flow (syn/platform.tcl)
sta::set_preset_clr_arcs_enabled 1
source [file join [file dirname [info script]] reset_crossing.tcl]

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

proc bus_name {pin} {
  regsub -all {\[[0-9]+\]|\$[^/]*} [get_full_name $pin] {} name
  return $name
}

# Worst setup slack at the slow corner, worst hold slack at the fast one, and the worst path
# to each register bus or port with its logic depth and its longest stage, for every bus that
# fails and at least 20. The start and end registers are not counted in the depth.
proc report_design {title args} {
  set file [open $::report a]
  puts $file "\n$title"
  close $file
  report_checks -path_delay max -scenes WC {*}$args -format slack_only -digits 1 >> $::report
  report_checks -path_delay min -scenes BC {*}$args -format slack_only -digits 1 >> $::report
  report_tns -max -digits 1 >> $::report

  set worst {}
  foreach path_end [find_timing_paths -path_delay max -scenes WC {*}$args \
                      -group_path_count 50000 -endpoint_path_count 1] {
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    if {[dict exists $worst [bus_name $end]]} {
      continue
    }
    if {[dict size $worst] >= 20 && [get_property $path_end slack] >= 0} {
      break
    }
    set cells {}
    set arrival 0.0
    set stage 0.0
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if {![get_property $pin is_port]} {
        lappend cells [get_full_name [$pin instance]]
      }
      set stage [expr {max($stage, [get_property $point arrival] - $arrival)}]
      set arrival [get_property $point arrival]
    }
    set depth [llength [lsort -unique $cells]]
    foreach pin [list $start $end] {
      if {![get_property $pin is_port]} {
        incr depth -1
      }
    }
    dict set worst [bus_name $end] [format "%8.1f %5d %8.1f  %s -> %s" \
      [get_property $path_end slack] $depth $stage [get_full_name $start] [get_full_name $end]]
  }
  set file [open $::report a]
  puts $file "\n   slack depth  longest  start -> end"
  puts $file [join [dict values $worst] "\n"]
  close $file

  report_checks -path_delay max -scenes WC {*}$args -group_path_count 3 \
    -endpoint_path_count 1 -fields {fanout} -digits 1 >> $::report
  report_checks -path_delay min -scenes BC {*}$args -fields {fanout} -digits 1 >> $::report
}

# Modules named in OLM_TIMING_MODELS are timed alone, register to register, and each is then
# replaced in the top by a timing model of its ports. A flat netlist of the block does not fit
# in memory, and the model keeps every path that crosses the module boundary.
set abstract {}
set file [open $netlist]
while {[gets $file line] >= 0} {
  if {[regexp {^module ([A-Za-z0-9_]+)\(} $line -> module]} {
    foreach base $::env(OLM_TIMING_MODELS) {
      if {[regexp "^${base}(_\[0-9\]+)?\$" $module] && $module ne $::env(DESIGN_NAME)} {
        lappend abstract $module
      }
    }
  }
}
close $file

foreach module $abstract {
  read_verilog $netlist
  link_design $module
  read_sdc $sdc
  report_design "module $module, register to register" -from [all_registers] \
    -to [all_registers]
  foreach corner $::env(CORNERS) {
    write_timing_model -scene $corner -library_name ${module}_$corner \
      $models/${module}_$corner.lib
  }
}

# the top, with the model of each module above
foreach module $abstract {
  foreach corner $::env(CORNERS) {
    read_liberty -corner $corner $models/${module}_$corner.lib
  }
}
set top_netlist $models/1_2_yosys_top.v
set in [open $netlist]
set out [open $top_netlist w]
set keep 1
while {[gets $in line] >= 0} {
  if {[regexp {^module ([A-Za-z0-9_]+)\(} $line -> module] && $module in $abstract} {
    set keep 0
  }
  if {$keep} {
    puts $out $line
  }
  if {!$keep && [string match endmodule* $line]} {
    set keep 1
  }
}
close $in
close $out

read_verilog $top_netlist
link_design $::env(DESIGN_NAME)
read_sdc $sdc
set drivers [ideal_reset_drivers]
set file [open $report a]
puts $file "\nideal reset drivers: [lsort $drivers]"
close $file
report_design "top $::env(DESIGN_NAME), models: [lsort $abstract]"

# assertion of the datapath reset, through the flops that it clears, into registers on the
# system reset, with both checks at both corners
set crossing [reset_crossing]
set file [open $report a]
puts $file "\ndatapath reset assertion into system reset registers"
if {$crossing eq {}} {
  puts $file "none, the design has one reset"
}
close $file
if {$crossing ne {}} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      report_checks -path_delay $delay -scenes $corner {*}$crossing \
        -fields {fanout input_pins} -digits 1 >> $report
    }
  }
}
