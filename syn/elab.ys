# =============================================================================
# elab.ys : read the whole design and check its structure
# =============================================================================
read_slang -f rtl/mzd.f --top mzd_top
hierarchy -top mzd_top
proc
# no latches, no combinational loops, no undriven or multiply driven nets
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
