# =============================================================================
# sched_links.sby : proofs of the links inside mzd_sched, two cells and engines
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mzd_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_rr_arb.sv mzd_sched_ctx_ram.sv mzd_sched_slots.sv mzd_sched_dwrr.sv mzd_sched_retire.sv mzd_sched_stream.sv mzd_sched.sv formal_live.sv formal_engine_model.sv sched_links_formal.sv --top sched_links_formal
prep -top sched_links_formal
setundef -undriven -anyseq

[files]
rtl/pkg/mzd_pkg.sv
rtl/common/mzd_fifo.sv
dv/formal/common/mzd_ram_sp.sv
rtl/common/mzd_rr_arb.sv
rtl/sched/mzd_sched_ctx_ram.sv
rtl/sched/mzd_sched_slots.sv
rtl/sched/mzd_sched_dwrr.sv
rtl/sched/mzd_sched_retire.sv
rtl/sched/mzd_sched_stream.sv
rtl/sched/mzd_sched.sv
dv/formal/common/formal_live.sv
dv/formal/common/formal_engine_model.sv
dv/formal/sched_links/sched_links_formal.sv
