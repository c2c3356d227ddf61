# =============================================================================
# elab.ys : read the whole design and check its structure
# =============================================================================
read_slang -f rtl/mzd.f --top mzd_top
hierarchy -top mzd_top
proc

# no latches
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr

# no combinational loops, no undriven or multiply driven nets
techmap -map syn/elab_slice.v t:$buf t:$mux
check -assert
