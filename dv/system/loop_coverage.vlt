// =============================================================================
// loop_coverage.vlt : coverage scope of the loop test
// =============================================================================

`verilator_config

coverage_off -file "*rtl/ldpc/*"
