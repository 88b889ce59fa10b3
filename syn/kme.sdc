# =============================================================================
# kme.sdc : timing constraints of both engines, 333 MHz
# =============================================================================
# Units follow the first Liberty library read, picoseconds for ASAP7.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clock_period 3000

create_clock -name clk -period $clock_period [get_ports clk]

# Hold compares the launch and capture of one clock edge, so the cycle jitter
# in the setup figure does not apply to it. The hold figure covers the skew
# left between estimate and extraction.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# -----------------------------------------------------------------------------
# Port drive and load
# -----------------------------------------------------------------------------
# Every data input is driven by an x2 buffer of the library, and every output
# drives about four such buffer inputs, as a block beside others in a
# floorplan sees. Loads are in fF. The reset gets its driver in kme_reset.sdc.
set port_driver BUFx2_ASAP7_75t_R
set port_load   2.0

set driven_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk rst_n} [get_full_name $port]] < 0} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell $port_driver -pin Y $driven_inputs
set_load $port_load [all_outputs]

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
