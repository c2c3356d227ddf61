# =============================================================================
# sched.sby : mzd_sched proofs with two cells
# =============================================================================

[tasks]
bmc_e1
bmc_reenable
cover_e1

[options]
bmc_e1: mode bmc
bmc_e1: depth 17
bmc_reenable: mode bmc
bmc_reenable: depth 20
cover_e1: mode cover
cover_e1: depth 20

[engines]
bmc_e1: abc bmc3
bmc_reenable: abc bmc3
cover_e1: smtbmc yices

[script]
bmc_e1: read_slang -G NumEngines=1 mzd_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_rr_arb.sv mzd_sched_ctx_ram.sv mzd_sched_slots.sv mzd_sched_dwrr.sv mzd_sched_retire.sv mzd_sched_stream.sv mzd_sched.sv formal_live.sv formal_engine_model.sv formal_prep_model.sv formal_stream_queue.sv formal_tracked_job.sv sched_formal.sv --top sched_formal
bmc_reenable: read_slang -G NumEngines=1 mzd_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_rr_arb.sv mzd_sched_ctx_ram.sv mzd_sched_slots.sv mzd_sched_dwrr.sv mzd_sched_retire.sv mzd_sched_stream.sv mzd_sched.sv formal_live.sv formal_engine_model.sv formal_prep_model.sv formal_stream_queue.sv formal_tracked_job.sv sched_formal.sv --top sched_formal
cover_e1: read_slang -G NumEngines=1 mzd_pkg.sv mzd_fifo.sv mzd_ram_sp.sv mzd_rr_arb.sv mzd_sched_ctx_ram.sv mzd_sched_slots.sv mzd_sched_dwrr.sv mzd_sched_retire.sv mzd_sched_stream.sv mzd_sched.sv formal_live.sv formal_engine_model.sv formal_prep_model.sv formal_stream_queue.sv formal_tracked_job.sv sched_formal.sv --top sched_formal
prep -top sched_formal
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
dv/formal/common/formal_prep_model.sv
dv/formal/common/formal_stream_queue.sv
dv/formal/common/formal_tracked_job.sv
dv/formal/sched/sched_formal.sv
