# =============================================================================
# llr.sby : mzd_llr drain proof and covers with two cells
# =============================================================================

[tasks]
prove
cover
cover_wrap

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
cover_wrap: mode cover
cover_wrap: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
cover_wrap: smtbmc yices

[script]
prove: read_slang mzd_pkg.sv mzd_fifo.sv mzd_llr_drain.sv llr_formal.sv --top llr_formal
cover: read_slang -D LLR_COVER mzd_pkg.sv mzd_fifo.sv mzd_llr_drain.sv llr_formal.sv --top llr_formal
cover_wrap: read_slang -D LLR_COVER -D LLR_COVER_WRAP mzd_pkg.sv mzd_fifo.sv mzd_llr_drain.sv llr_formal.sv --top llr_formal
prep -top llr_formal
setundef -undriven -anyseq

[files]
rtl/pkg/mzd_pkg.sv
rtl/common/mzd_fifo.sv
rtl/llr/mzd_llr_drain.sv
dv/formal/llr/llr_formal.sv
