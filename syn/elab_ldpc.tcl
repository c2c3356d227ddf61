# =============================================================================
# elab_ldpc.tcl : read one LDPC unit named by LDPC_TOP
# =============================================================================
yosys read_slang -f rtl/mzd_ldpc.f --top $::env(LDPC_TOP)
yosys hierarchy -top $::env(LDPC_TOP)
