# =============================================================================
# synth.tcl : synthesis of one top level at the slow corner
# =============================================================================
# Arguments: output folder, file list, top module, modules kept in place
# (optional, for the equivalence check by units).
set out_dir   [lindex $argv 0]
set file_list [lindex $argv 1]
set top       [lindex $argv 2]
set kept      [lindex $argv 3]

set platform  $::env(FLOW_HOME)/platforms/asap7
set lib_dir   $platform/lib/NLDM

# -----------------------------------------------------------------------------
# Libraries, slow corner, macros last
# -----------------------------------------------------------------------------
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/fakeram7_64x256.lib \
    $lib_dir/fakeram7_256x32.lib \
    $lib_dir/fakeram7_128x64.lib]

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set sources {}
set includes {}
foreach line [split [string trim [read [open $file_list]]] "\n"] {
  set line [string trim $line]
  if {$line eq ""} { continue }
  if {[string match "+incdir+*" $line]} {
    lappend includes [string range $line 8 end]
  } else {
    lappend sources $line
  }
}
set include_args {}
foreach dir $includes { lappend include_args -include $dir }
set_design_rules -same_polarity
if {$kept ne ""} {
  set_keep_hierarchy -in_place $kept
}
read_rtl -top $top {*}$include_args {*}$sources
link_design $top
read_sdc syn/kme.sdc

set_thread_count 8
synthesize -effort 2

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
write_netlist $out_dir/$top.v
report_wns -max
report_tns -max
report_wns -min
report_cell_usage
report_checks -path_count 10 -group_path_count 10 -format end
report_checks -path_count 1
report_estimate -path_count 10
