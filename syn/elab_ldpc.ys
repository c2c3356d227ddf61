# =============================================================================
# elab_ldpc.ys : read the LDPC decoder and check its structure
# =============================================================================
# the unit named by LDPC_TOP
tcl syn/elab_ldpc.tcl
proc
# no latches, no combinational loops, no undriven or multiply driven nets
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
