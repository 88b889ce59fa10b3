// =============================================================================
// coverage.vlt : coverage points kept to the shipped RTL
// =============================================================================
`verilator_config

coverage_off -file "dv/*"
coverage_off -file "rtl/sva/*"
coverage_off -file "rtl/macros/*"
