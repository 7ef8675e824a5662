current_design $::env(DESIGN_NAME)

# 368.64 MHz, in ps
set clk_period 2713

create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against clk_io, a virtual clock in phase with clk, while clocks are ideal. From
# clock tree synthesis on, syn/cts_timing.tcl takes the same budgets from the clock at one register
# of the block, so that a port is not taken to change at the ideal edge while the registers of
# this block see the edge late.
create_clock -name clk_io -period $clk_period

# port budgets, a fifth of the period at most and a hold margin at least
set input_ports [all_inputs -no_clocks]
set output_ports [all_outputs]

set_input_delay -max [expr {0.20 * $clk_period}] -clock clk_io $input_ports
set_input_delay -min [expr {0.02 * $clk_period}] -clock clk_io $input_ports
set_output_delay -max [expr {0.20 * $clk_period}] -clock clk_io $output_ports
set_output_delay -min [expr {0.02 * $clk_period}] -clock clk_io $output_ports

# The reset nets reach every control flop unbuffered until placement, so recovery and
# removal at the asynchronous pins are left out through synthesis and placement. The flow
# lifts this exception before clock tree synthesis (syn/cts_timing.tcl), and recovery and
# removal are timed and repaired from then on.
set_false_path -to [all_registers -async_pins]

# In olm_top, rst_n is the external reset of the block. Its assertion clears every register of
# both resets at once and asynchronously, and no state taken while it is low is used, so paths
# from it through the clear and preset arcs are not timed. The soft reset's path into the system
# reset registers is timed. A unit laid out alone takes the datapath reset at rst_n, which stays
# timed there.
if {$::env(DESIGN_NAME) eq "olm_top"} {
  set_false_path -from [get_ports rst_n] -through [all_registers -async_pins]
}
