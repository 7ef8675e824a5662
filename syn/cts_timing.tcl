# placement has buffered the reset nets, so recovery and removal are timed from here on
unset_path_exceptions -to [all_registers -async_pins]

# The ports move with the clock tree of a neighbouring unit, whose registers see about the same
# insertion delay as those of this block. Source latency is kept when the flow propagates clocks.
set_clock_latency -source $::env(OLM_IO_LATENCY) [get_clocks clk_io]
