# =============================================================================
# ldpc_progress.sby : mzd_ldpc_core block length at the smallest graph
# =============================================================================

[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 76
reach: mode bmc
reach: depth 76
reach: expect fail

[engines]
abc bmc3

[script]
bmc: read_slang mzd_ldpc_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_ram_1r1w.sv mzd_ldpc_bg_rom.sv mzd_ldpc_rotate.sv mzd_ldpc_shift.sv mzd_ldpc_cnu.sv mzd_ldpc_seq.sv mzd_ldpc_core.sv formal_live.sv ldpc_progress_formal.sv --top ldpc_progress_formal
reach: read_slang -G Bound=63 mzd_ldpc_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_ram_1r1w.sv mzd_ldpc_bg_rom.sv mzd_ldpc_rotate.sv mzd_ldpc_shift.sv mzd_ldpc_cnu.sv mzd_ldpc_seq.sv mzd_ldpc_core.sv formal_live.sv ldpc_progress_formal.sv --top ldpc_progress_formal
setundef -undriven -anyseq
prep -top ldpc_progress_formal

[files]
rtl/ldpc/mzd_ldpc_pkg.sv
rtl/common/mzd_fifo.sv
dv/formal/common/mzd_ram_sp.sv
dv/formal/common/mzd_ram_1r1w.sv
rtl/ldpc/mzd_ldpc_bg_rom.sv
rtl/ldpc/mzd_ldpc_rotate.sv
rtl/ldpc/mzd_ldpc_shift.sv
dv/formal/ldpc_core/mzd_ldpc_cnu.sv
rtl/ldpc/mzd_ldpc_seq.sv
rtl/ldpc/mzd_ldpc_core.sv
dv/formal/common/formal_live.sv
dv/formal/ldpc_progress/ldpc_progress_formal.sv
