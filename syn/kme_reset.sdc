# =============================================================================
# kme_reset.sdc : reset delay and driver once the reset is buffered
# =============================================================================
# Read after placement, on top of kme.sdc. The reset is a synchronous data
# input like the bus ports and gets the same shares of the period and the
# same driver.
set reset_period [get_property [get_clocks clk] period]

set_input_delay -max [expr {0.20 * $reset_period}] -clock clk [get_ports rst_n]
set_input_delay -min [expr {0.02 * $reset_period}] -clock clk [get_ports rst_n]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports rst_n]
