# =============================================================================
# ldpc_egress.sby : mzd_ldpc_egress stream proofs at ZMAX 4
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang mzd_ldpc_pkg.sv mzd_fifo.sv mzd_ldpc_shift.sv mzd_ldpc_walk.sv mzd_ldpc_k0.sv mzd_ldpc_crc.sv mzd_ldpc_egress.sv formal_live.sv ldpc_egress_formal.sv --top ldpc_egress_formal
setundef -undriven -anyseq
prep -top ldpc_egress_formal

[files]
rtl/ldpc/mzd_ldpc_pkg.sv
rtl/common/mzd_fifo.sv
rtl/ldpc/mzd_ldpc_shift.sv
rtl/ldpc/mzd_ldpc_walk.sv
rtl/ldpc/mzd_ldpc_k0.sv
rtl/ldpc/mzd_ldpc_crc.sv
rtl/ldpc/mzd_ldpc_egress.sv
dv/formal/common/formal_live.sv
dv/formal/ldpc_egress/ldpc_egress_formal.sv
