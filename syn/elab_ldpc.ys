# =============================================================================
# elab_ldpc.ys : read the LDPC decoder and check its structure
# =============================================================================
read_slang -f rtl/mzd_ldpc.f --top mzd_ldpc_top
hierarchy -top mzd_ldpc_top
proc

# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# no combinational loops, no undriven or multiply driven nets
techmap -map syn/elab_slice.v t:$buf t:$mux
check -assert
