# =============================================================================
# elab_ldpc_z32.ys : read the ZMAX 32 LDPC decoder and check it
# =============================================================================
read_slang -D LDPC_ZMAX=32 -f rtl/mzd_ldpc.f syn/mzd_ldpc_zmax_build.sv --top mzd_ldpc_zmax_build
hierarchy -top mzd_ldpc_zmax_build
proc

# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# no combinational loops, no undriven or multiply driven nets
techmap -map syn/elab_slice.v t:$buf t:$mux
check -assert
