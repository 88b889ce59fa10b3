`verilator_config
// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================

// The results unit reports idle for its checker; job control waits on the
// trailer handshake instead.
lint_off -rule UNUSEDSIGNAL -file "rtl/kme_top.v" -match "*'results_idle'*"
