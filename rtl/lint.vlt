// =============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// =============================================================================

`verilator_config

// The package holds the limits and formats of every build, and a single build uses only some
lint_off -rule UNUSEDPARAM -file "*mzd_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*mzd_ldpc_pkg.sv"

// Assertions use the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
