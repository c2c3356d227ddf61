# =============================================================================
# elab_ldpc_z32.ys : read the ZMAX 32 LDPC decoder and check it
# =============================================================================
read_slang -f rtl/mzd_ldpc.f syn/mzd_ldpc_build.sv --top mzd_ldpc_build -G ZMax=32
hierarchy -top mzd_ldpc_build
proc

# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# no combinational loops, no undriven or multiply driven nets
techmap -map syn/elab_slice.v t:$buf t:$mux
check -assert
