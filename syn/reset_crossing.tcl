# Registers whose asynchronous pins are reached by the given reset sources. The clear arcs are
# turned off while the fanout is traced, so that it stops at those pins.
proc reset_registers {sources} {
  set enabled [sta::preset_clr_arcs_enabled]
  sta::set_preset_clr_arcs_enabled 0
  set async [dict create]
  foreach pin [all_registers -async_pins] {
    dict set async [get_full_name $pin] 1
  }
  set cells [dict create]
  foreach pin [get_fanout -from $sources -flat -endpoints_only] {
    if {[dict exists $async [get_full_name $pin]]} {
      dict set cells [get_full_name [$pin instance]] 1
    }
  }
  sta::set_preset_clr_arcs_enabled $enabled
  return $cells
}

# Ports and registers that drive the asynchronous pins of the registers, one for a design with
# one reset. Pins tied to a constant are their own startpoints and are left out.
proc reset_roots {} {
  # get_fanin stops OpenSTA with a segmentation fault when it is given no pins
  set async [all_registers -async_pins]
  if {[llength $async] == 0} {
    return {}
  }
  set enabled [sta::preset_clr_arcs_enabled]
  sta::set_preset_clr_arcs_enabled 0
  set clocks [dict create]
  foreach pin [all_registers -clock_pins] {
    dict set clocks [get_full_name $pin] 1
  }
  set roots {}
  foreach root [get_fanin -to $async -flat -startpoints_only] {
    set name [get_full_name $root]
    if {[dict exists $clocks $name] || [llength [get_ports -quiet $name]] > 0} {
      lappend roots $name
    }
  }
  sta::set_preset_clr_arcs_enabled $enabled
  return $roots
}

# the cell output that drives a net of the top, below any hierarchical pin
proc net_driver {name} {
  set drivers {}
  foreach pin [get_pins -quiet -of_objects [get_nets -quiet $name] -filter "direction==output"] {
    if {![get_property $pin is_hierarchical]} {
      lappend drivers $pin
    }
  }
  return $drivers
}

# clock pins of the registers that drive a net of the top, through its logic
proc net_registers {name} {
  set net [get_nets -quiet $name]
  if {[llength $net] == 0} {
    return {}
  }
  set enabled [sta::preset_clr_arcs_enabled]
  sta::set_preset_clr_arcs_enabled 0
  set clocks [dict create]
  foreach pin [all_registers -clock_pins] {
    dict set clocks [get_full_name $pin] 1
  }
  set registers {}
  foreach pin [get_fanin -to $net -flat -startpoints_only] {
    if {[dict exists $clocks [get_full_name $pin]]} {
      lappend registers $pin
    }
  }
  sta::set_preset_clr_arcs_enabled $enabled
  return $registers
}

# Start, datapath clear pins and system reset data pins of the paths along which the assertion
# of the datapath reset reaches registers on the system reset, or nothing for a design with
# one reset. A unit laid out alone takes the datapath reset at rst_n and the system reset at
# sys_rst_n or out_rst_n. In olm_top the path starts at the soft reset register of olm_regs.
proc reset_crossing {} {
  set system [get_ports -quiet {sys_rst_n out_rst_n}]
  if {[llength [get_ports -quiet rst_n]] > 0 && [llength $system] > 0} {
    set start [get_ports rst_n]
    set datapath [get_ports rst_n]
  } elseif {[llength [net_driver dp_rst_n]] > 0 && [llength [net_driver sys_rst_n]] > 0
            && [llength [net_registers soft_rst]] > 0} {
    set start [net_registers soft_rst]
    set datapath [net_driver dp_rst_n]
    set system [net_driver sys_rst_n]
  } elseif {[llength [reset_roots]] > 1} {
    error "the design has more than one reset and no datapath and system reset were found"
  } else {
    return {}
  }

  set datapath_cells [reset_registers $datapath]
  set system_cells [reset_registers $system]
  set clear_pins {}
  foreach pin [all_registers -async_pins] {
    if {[dict exists $datapath_cells [get_full_name [$pin instance]]]} {
      lappend clear_pins $pin
    }
  }
  set data_pins {}
  foreach pin [all_registers -data_pins] {
    if {[dict exists $system_cells [get_full_name [$pin instance]]]} {
      lappend data_pins $pin
    }
  }
  if {[llength $clear_pins] == 0 || [llength $data_pins] == 0} {
    return {}
  }
  return [list -from $start -through $clear_pins -to $data_pins]
}

# Reset nets have no buffers before placement, so the timing after synthesis takes them as
# ideal, as it takes the clock. The cell that drives an asynchronous pin then adds no delay and
# no transition, instead of the delay of one cell driving every pin of the reset.
proc ideal_reset_drivers {} {
  set enabled [sta::preset_clr_arcs_enabled]
  sta::set_preset_clr_arcs_enabled 0
  set async [all_registers -async_pins]
  set sinks [dict create]
  foreach pin $async {
    dict set sinks [get_full_name $pin] 1
  }
  set drivers {}
  foreach pin [get_fanin -to $async -flat -pin_levels 1] {
    set name [get_full_name $pin]
    if {[dict exists $sinks $name] || [llength [get_ports -quiet $name]] > 0} {
      continue
    }
    set inputs [get_pins -of_objects [get_cells -of_objects $pin] -filter "direction==input"]
    foreach corner $::env(CORNERS) {
      set_assigned_delay -cell -scene $corner -from $inputs -to $pin 0
      set_assigned_transition -scene $corner 0 $pin
    }
    lappend drivers $name
  }
  sta::set_preset_clr_arcs_enabled $enabled
  return $drivers
}
