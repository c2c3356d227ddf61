# =============================================================================
# ldpc_core.sby : mzd_ldpc_core control proofs, datapath abstracted
# =============================================================================

[tasks]
bmc
bmc_short
bmc_slots
cover

[options]
bmc: mode bmc
bmc: depth 23
bmc_short: mode bmc
bmc_short: depth 27
bmc_slots: mode bmc
bmc_slots: depth 20
cover: mode cover
cover: depth 28

[engines]
bmc: abc bmc3
bmc_short: abc bmc3
bmc_slots: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang mzd_ldpc_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_ram_1r1w.sv mzd_ldpc_rotate.sv mzd_ldpc_shift.sv mzd_ldpc_cnu.sv mzd_ldpc_seq.sv mzd_ldpc_core.sv formal_live.sv ldpc_core_formal.sv --top ldpc_core_formal
bmc_short: read_slang -D LDPC_FORMAL_SHORT_LAYERS mzd_ldpc_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_ram_1r1w.sv mzd_ldpc_rotate.sv mzd_ldpc_shift.sv mzd_ldpc_cnu.sv mzd_ldpc_seq.sv mzd_ldpc_core.sv formal_live.sv ldpc_core_formal.sv --top ldpc_core_formal
bmc_slots: read_slang mzd_ldpc_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_ram_1r1w.sv mzd_ldpc_rotate.sv mzd_ldpc_shift.sv mzd_ldpc_cnu.sv mzd_ldpc_seq.sv mzd_ldpc_core.sv formal_live.sv ldpc_core_formal.sv --top ldpc_core_formal
cover: read_slang -D LDPC_FORMAL_SHORT_LAYERS mzd_ldpc_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_ram_1r1w.sv mzd_ldpc_rotate.sv mzd_ldpc_shift.sv mzd_ldpc_cnu.sv mzd_ldpc_seq.sv mzd_ldpc_core.sv formal_live.sv ldpc_core_formal.sv --top ldpc_core_formal
setundef -undriven -anyseq
prep -top ldpc_core_formal

[files]
rtl/ldpc/mzd_ldpc_pkg.sv
rtl/common/mzd_fifo.sv
dv/formal/common/mzd_ram_sp.sv
dv/formal/common/mzd_ram_1r1w.sv
rtl/ldpc/mzd_ldpc_rotate.sv
rtl/ldpc/mzd_ldpc_shift.sv
dv/formal/ldpc_core/mzd_ldpc_cnu.sv
dv/formal/ldpc_core/mzd_ldpc_seq.sv
rtl/ldpc/mzd_ldpc_core.sv
dv/formal/common/formal_live.sv
dv/formal/ldpc_core/ldpc_core_formal.sv
