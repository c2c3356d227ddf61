# =============================================================================
# fifo.sby : mzd_fifo proofs at depths 3 and 4
# =============================================================================

[tasks]
prove_d3
prove_d4

[options]
mode prove

[engines]
abc pdr

[script]
prove_d3: read_slang -G Depth=3 mzd_fifo.sv fifo_formal.sv --top fifo_formal
prove_d4: read_slang -G Depth=4 mzd_fifo.sv fifo_formal.sv --top fifo_formal
prep -top fifo_formal

[files]
rtl/common/mzd_fifo.sv
dv/formal/fifo/fifo_formal.sv
