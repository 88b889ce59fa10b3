# =============================================================================
# kme.sdc : timing constraints of both engines, 333 MHz
# =============================================================================
# Units follow the first Liberty library read, picoseconds for ASAP7.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 3000

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port delays as shares of the period
# -----------------------------------------------------------------------------
# Group         input max  input min  output max  output min
set port_shares {
  s_axil_       0.20       0.02       0.20        0.02
  m_axi_        0.20       0.02       0.20        0.02
  m_axis_       0.20       0.02       0.20        0.02
  s_axis_       0.20       0.02       0.20        0.02
  irq           -          -          0.40        0.02
}

# The reset is left out here and constrained by kme_reset.sdc once the
# layout has buffered it, because its fanout is every register.
foreach {prefix in_max in_min out_max out_min} $port_shares {
  set inputs {}
  foreach port [all_inputs] {
    if {[string match ${prefix}* [get_full_name $port]]} {
      lappend inputs $port
    }
  }
  set outputs {}
  foreach port [all_outputs] {
    if {[string match ${prefix}* [get_full_name $port]]} {
      lappend outputs $port
    }
  }

  if {[llength $inputs] > 0} {
    set_input_delay  -max [expr {$in_max * $clock_period}]  -clock clk $inputs
    set_input_delay  -min [expr {$in_min * $clock_period}]  -clock clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max [expr {$out_max * $clock_period}] -clock clk $outputs
    set_output_delay -min [expr {$out_min * $clock_period}] -clock clk $outputs
  }
}
