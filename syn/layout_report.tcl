set report [file join $::env(REPORTS_DIR) olm_layout.rpt]
set file [open $report w]
set block [ord::get_db_block]

# cells and area by kind, physical-only cells apart
set um2 [expr {double([$block getDbUnitsPerMicron]) ** 2}]
set cells 0
set macros 0
set physical 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $um2}]
  if {$type eq "BLOCK"} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[string match "CORE_*" $type] || [string match "ENDCAP*" $type]} {
    incr physical
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $um2}]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $um2}]
puts $file "cells $cells"
puts $file "macros $macros"
puts $file "physical-only cells $physical"
puts $file [format "cell area %.1f um^2" $cell_area]
puts $file [format "macro area %.1f um^2" $macro_area]
puts $file [format "core area %.1f um^2, die area %.1f um^2" $core_area $die_area]
puts $file [format "utilization %.1f%%" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# nets with two or more pins and no wire
set nets 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend open_nets [$net getName]
  }
}
puts $file "signal nets $nets"
puts $file "unrouted nets [llength $open_nets]"
foreach name [lrange $open_nets 0 19] {
  puts $file "  unrouted $name"
}

# violations left by the detailed router
set drc_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {[file exists $drc_file]} {
  set drc [open $drc_file r]
  set violations [regexp -all {violation type} [read $drc]]
  close $drc
  puts $file "router DRC violations $violations"
} else {
  puts $file "router DRC violations unknown, no $drc_file"
}

# ports without a minimum or a maximum delay, from the constraints as they stand after the flow
set port_sdc [file join $::env(OBJECTS_DIR) olm_layout_ports.sdc]
write_sdc $port_sdc
set sdc [open $port_sdc r]
regsub -all {\\\n} [read $sdc] { } constraints
close $sdc
set delays [dict create]
foreach line [split $constraints "\n"] {
  if {![regexp {^set_(input|output)_delay } $line]} {
    continue
  }
  foreach {kind values} {limits {min max} edges {rise fall}} {
    set $kind {}
    foreach value $values {
      if {[string match "* -$value *" $line]} {
        lappend $kind $value
      }
    }
    if {[llength [set $kind]] == 0} {
      set $kind $values
    }
  }
  foreach {match names} [regexp -all -inline {get_ports \{([^\}]*)\}} $line] {
    foreach name $names {
      foreach limit $limits {
        foreach edge $edges {
          dict set delays "$name $limit $edge" 1
        }
      }
    }
  }
}
foreach limit {min max} {
  set missing($limit) {}
  foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
    set name [get_full_name $port]
    if {![dict exists $delays "$name $limit rise"] || ![dict exists $delays "$name $limit fall"]} {
      lappend missing($limit) $name
    }
  }
}
puts $file "ports without a minimum delay [llength $missing(min)]"
foreach name [lrange $missing(min) 0 19] {
  puts $file "  no minimum delay $name"
}
puts $file "ports without a maximum delay [llength $missing(max)]"
foreach name [lrange $missing(max) 0 19] {
  puts $file "  no maximum delay $name"
}

# a block with asynchronous pins must report recovery and removal
puts $file "asynchronous pins [llength [all_registers -async_pins]]"

# worst slack of each check at each corner, "none" where no path ends in such a check
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set worst [dict create]
    foreach path_end [find_timing_paths -path_delay $delay -scenes $corner \
                        -group_path_count 1 -endpoint_path_count 1] {
      set role [lindex [$path_end check_role] end]
      set slack [get_property $path_end slack]
      if {![dict exists $worst $role] || $slack < [dict get $worst $role]} {
        dict set worst $role $slack
      }
    }
    set checks [expr {$delay eq "max" ? {setup recovery} : {hold removal}}]
    foreach check $checks {
      set slack none
      if {[dict exists $worst $check]} {
        set slack [format %.1f [dict get $worst $check]]
      }
      puts $file "$check $corner $slack"
    }
  }
}

# Assertion of the datapath reset, through the flops that it clears, into registers on the
# system reset. The arcs are enabled by syn/platform.tcl, and "none" means no such path.
puts $file "preset and clear arcs [sta::preset_clr_arcs_enabled]"
source [file join [file dirname [info script]] reset_crossing.tcl]
set crossing [reset_crossing]
foreach corner $::env(CORNERS) {
  foreach {delay check} {max setup min hold} {
    set slack none
    if {$crossing ne {}} {
      set path_ends [find_timing_paths -path_delay $delay -scenes $corner {*}$crossing]
      if {[llength $path_ends] > 0} {
        set slack [format %.1f [get_property [lindex $path_ends 0] slack]]
      }
    }
    puts $file "reset crossing $check $corner $slack"
  }
}
close $file

report_tns -max -digits 1 >> $report
report_tns -min -digits 1 >> $report
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -digits 1 >> $report
  report_checks -path_delay min -scenes $corner -digits 1 >> $report
}
report_check_types -max_slew -max_capacitance -violators >> $report
if {$crossing ne {}} {
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      report_checks -path_delay $delay -scenes $corner {*}$crossing \
        -fields {fanout input_pins} -digits 1 >> $report
    }
  }
}
