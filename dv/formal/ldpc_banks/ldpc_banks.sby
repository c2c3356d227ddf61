# =============================================================================
# ldpc_banks.sby : mzd_ldpc_banks ownership and order proofs
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang mzd_ldpc_pkg.sv mzd_ram_sp.sv mzd_ram_1r1w.sv mzd_ldpc_banks.sv formal_live.sv ldpc_banks_formal.sv --top ldpc_banks_formal
setundef -undriven -anyseq
prep -top ldpc_banks_formal

[files]
rtl/ldpc/mzd_ldpc_pkg.sv
dv/formal/common/mzd_ram_sp.sv
dv/formal/common/mzd_ram_1r1w.sv
rtl/ldpc/mzd_ldpc_banks.sv
dv/formal/common/formal_live.sv
dv/formal/ldpc_banks/ldpc_banks_formal.sv
