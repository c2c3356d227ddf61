# =============================================================================
# sched_retire.sby : mzd_sched_retire proofs with two cells and two engines
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang mzd_pkg.sv mzd_fifo.sv mzd_rr_arb.sv mzd_sched_retire.sv formal_live.sv formal_engine_model.sv formal_tracked_job.sv sched_retire_formal.sv --top sched_retire_formal
prep -top sched_retire_formal
setundef -undriven -anyseq

[files]
rtl/pkg/mzd_pkg.sv
rtl/common/mzd_fifo.sv
rtl/common/mzd_rr_arb.sv
rtl/sched/mzd_sched_retire.sv
dv/formal/common/formal_live.sv
dv/formal/common/formal_engine_model.sv
dv/formal/common/formal_tracked_job.sv
dv/formal/sched_retire/sched_retire_formal.sv
