# =============================================================================
# kme.sdc : timing constraints of the engine, 333 MHz
# =============================================================================
# Units follow the first Liberty library read, picoseconds for ASAP7.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period      3000
set input_max         600
set input_min         50
set output_max        600
set output_min        50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Data ports
# -----------------------------------------------------------------------------
# The reset is left out until it is buffered in layout, so only data pins
# carry delays before placement.
set data_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ne "clk" && $name ne "rst_n"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk $data_outputs
set_output_delay -min $output_min -clock clk $data_outputs
