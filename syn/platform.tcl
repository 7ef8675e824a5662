source $::env(PLATFORM_DIR)/liberty_suppressions.tcl

# Paths through the clear and preset arcs of the registers are timed in every step. The
# assertion of the datapath reset reaches registers on the system reset through the flops that
# it clears, and OpenSTA leaves those arcs out unless they are enabled.
sta::set_preset_clr_arcs_enabled 1
