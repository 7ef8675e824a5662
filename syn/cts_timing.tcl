# placement has buffered the reset nets, so recovery and removal are timed from here on
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}

# The register that drives or receives a port in a neighbouring unit sees a clock tree of about
# the same depth as the registers of this block. From here on the port budgets of the SDC are
# therefore taken from the clock as it arrives at one register of this block, at each corner,
# and no longer from the ideal edge.
set reference [get_pins [lindex [lsort [lmap pin [all_registers -edge_triggered -clock_pins] {
  get_full_name $pin
}]] 0]]
set period [get_property [get_clocks clk] period]
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

set_input_delay -max [expr {0.20 * $period}] -clock clk -reference_pin $reference $input_ports
set_input_delay -min [expr {0.02 * $period}] -clock clk -reference_pin $reference $input_ports
set_output_delay -max [expr {0.20 * $period}] -clock clk -reference_pin $reference $output_ports
set_output_delay -min [expr {0.02 * $period}] -clock clk -reference_pin $reference $output_ports
puts "ports timed from the clock at [get_full_name $reference]"
