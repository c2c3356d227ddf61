# =============================================================================
# sched_slots.sby : mzd_sched_slots proofs with two cells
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
read_slang mzd_pkg.sv mzd_sched_slots.sv formal_live.sv formal_prep_model.sv sched_slots_formal.sv --top sched_slots_formal
prep -top sched_slots_formal
setundef -undriven -anyseq

[files]
rtl/pkg/mzd_pkg.sv
rtl/sched/mzd_sched_slots.sv
dv/formal/common/formal_live.sv
dv/formal/common/formal_prep_model.sv
dv/formal/sched_slots/sched_slots_formal.sv
