# =============================================================================
# pnr_route_repair.tcl : timing repair of the routed design
# =============================================================================
# Sourced by the flow right after detailed routing. The repair extracts the
# routed wires, mends setup and hold on them, routes its changes and extracts
# again, so hold is met on the wires that the final report times rather than
# on the estimates of global routing.
define_process_corner -ext_model_index 0 X

repair_routed_timing \
    -setup_margin 0 \
    -hold_margin  $::env(KME_ROUTED_HOLD_MARGIN) \
    -extract_args [list -ext_model_file $::env(RCX_RULES)] \
    -route_args   $::additional_args
