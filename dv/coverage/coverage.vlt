// =============================================================================
// coverage.vlt : Verilator coverage scope
// =============================================================================

`verilator_config

// Testbench code gets no line points, which also keeps the large test
// coroutine free of counters. Cover points of tb_cover.sv are kept.
coverage_off -file "*dv/*"
