# =============================================================================
# llr.sby : mzd_llr drain proofs with two cells
# =============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang mzd_pkg.sv mzd_fifo.sv mzd_llr_drain.sv llr_formal.sv --top llr_formal
prep -top llr_formal
setundef -undriven -anyseq

[files]
rtl/pkg/mzd_pkg.sv
rtl/common/mzd_fifo.sv
rtl/llr/mzd_llr_drain.sv
dv/formal/llr/llr_formal.sv
