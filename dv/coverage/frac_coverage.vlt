// =============================================================================
// frac_coverage.vlt : coverage points kept to the refinement engine's own RTL
// =============================================================================
`verilator_config

// The shared units are measured by the integer engine's run, and their points
// would only lengthen the build of the top-level and system benches
coverage_off -file "dv/*"
coverage_off -file "rtl/*"
coverage_on -file "rtl/kme_frac_*"
