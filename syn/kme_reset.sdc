# =============================================================================
# kme_reset.sdc : reset input delay once the reset is buffered
# =============================================================================
# Read after placement, on top of kme.sdc. The reset is a synchronous data
# input like the bus ports and gets the same shares of the period.
set reset_period [get_property [get_clocks clk] period]

set_input_delay -max [expr {0.20 * $reset_period}] -clock clk [get_ports rst_n]
set_input_delay -min [expr {0.02 * $reset_period}] -clock clk [get_ports rst_n]
