# =============================================================================
# layout_figures.tcl : writes the figures of a routed layout
# =============================================================================
# Sourced at the end of the flow, with the extracted wires loaded.
set figures_file [open $::env(REPORTS_DIR)/kme_figures.rpt w]

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
proc kme_worst_slack {delay corner} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  return [get_property [lindex $paths 0] slack]
}

proc kme_total_negative_slack {delay corner} {
  set total 0.0
  set paths [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
               -group_path_count 1000000 -endpoint_path_count 1]
  foreach path $paths {
    set total [expr {$total + [get_property $path slack]}]
  }
  return [list $total [llength $paths]]
}

lassign [kme_total_negative_slack max WC] setup_tns setup_failing
lassign [kme_total_negative_slack min BC] hold_tns hold_failing
puts $figures_file "setup_wns_wc_ps      [kme_worst_slack max WC]"
puts $figures_file "setup_tns_wc_ps      $setup_tns"
puts $figures_file "setup_failing_wc     $setup_failing"
puts $figures_file "setup_wns_bc_ps      [kme_worst_slack max BC]"
puts $figures_file "hold_wns_bc_ps       [kme_worst_slack min BC]"
puts $figures_file "hold_tns_bc_ps       $hold_tns"
puts $figures_file "hold_failing_bc      $hold_failing"
puts $figures_file "hold_wns_wc_ps       [kme_worst_slack min WC]"

# -----------------------------------------------------------------------------
# Cells and areas
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set to_um [expr {1.0 / [$block getDbUnitsPerMicron]}]
set cells 0
set cell_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * $to_um * [$master getHeight] * $to_um}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getType] eq "CORE_SPACER" ||
            [string match -nocase "FILLER*" [$master getName]] ||
            [string match -nocase "DECAP*" [$master getName]] ||
            [string match -nocase "TAPCELL*" [$master getName]]} {
    continue
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set die  [$block getDieArea]
set core [$block getCoreArea]
set die_area  [expr {[$die dx] * $to_um * [$die dy] * $to_um}]
set core_area [expr {[$core dx] * $to_um * [$core dy] * $to_um}]

puts $figures_file "cells                $cells"
set registers 0
foreach register [all_registers -cells] {
  if {![string match fakeram* [get_property [get_property $register liberty_cell] name]]} {
    incr registers
  }
}
puts $figures_file "registers            $registers"
puts $figures_file "macros               $macros"
puts $figures_file "die_um               [format %.1f [expr {[$die dx] * $to_um}]] x [format %.1f [expr {[$die dy] * $to_um}]]"
puts $figures_file "die_area_um2         [format %.0f $die_area]"
puts $figures_file "core_area_um2        [format %.0f $core_area]"
puts $figures_file "cell_area_um2        [format %.0f $cell_area]"
puts $figures_file "macro_area_um2       [format %.0f $macro_area]"
puts $figures_file "utilization          [format %.3f [expr {$cell_area / ($core_area - $macro_area)}]]"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" && [$net getSigType] ne "CLOCK"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $figures_file "unrouted_nets        $unrouted"
close $figures_file

# -----------------------------------------------------------------------------
# Router rules on the final wires
# -----------------------------------------------------------------------------
# The routed timing repair routes its own changes after the router's report
# is written, so the rules are checked again on the final database.
drt::check_drc -output_file $::env(REPORTS_DIR)/6_final_drc.rpt

# -----------------------------------------------------------------------------
# Worst paths per corner
# -----------------------------------------------------------------------------
set paths_file $::env(REPORTS_DIR)/kme_paths.rpt
report_checks -path_delay max -corner WC -group_path_count 5 -format end > $paths_file
report_checks -path_delay min -corner BC -group_path_count 5 -format end >> $paths_file
report_checks -path_delay max -corner WC -fields {fanout} > $::env(REPORTS_DIR)/kme_worst_setup.rpt
report_checks -path_delay min -corner BC -fields {fanout} > $::env(REPORTS_DIR)/kme_worst_hold.rpt
