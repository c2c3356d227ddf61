# =============================================================================
# progress.sby : DWRR progress proofs, two or three cells, one or two engines
# =============================================================================

[tasks]
prove_c2
prove_c3
prove_c2_e2
prove_c3_e2
cover_c3

[options]
prove_c2: mode prove
prove_c2: depth 2
prove_c3: mode prove
prove_c3: depth 2
prove_c2_e2: mode prove
prove_c2_e2: depth 2
prove_c3_e2: mode prove
prove_c3_e2: depth 2
cover_c3: mode cover
cover_c3: depth 50

[engines]
prove_c2: smtbmc bitwuzla
prove_c3: smtbmc bitwuzla
prove_c2_e2: smtbmc bitwuzla
prove_c3_e2: smtbmc bitwuzla
cover_c3: smtbmc yices

[script]
prove_c2: read_slang -G NumCells=2 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv formal_prep_model.sv progress_formal.sv --top progress_formal
prove_c3: read_slang -G NumCells=3 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv formal_prep_model.sv progress_formal.sv --top progress_formal
prove_c2_e2: read_slang -G NumCells=2 -G NumEngines=2 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv formal_prep_model.sv progress_formal.sv --top progress_formal
prove_c3_e2: read_slang -G NumCells=3 -G NumEngines=2 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv formal_prep_model.sv progress_formal.sv --top progress_formal
cover_c3: read_slang -G NumCells=3 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv formal_prep_model.sv progress_formal.sv --top progress_formal
prep -top progress_formal

[files]
rtl/pkg/mzd_pkg.sv
rtl/common/mzd_rr_arb.sv
rtl/sched/mzd_sched_dwrr.sv
dv/formal/common/formal_prep_model.sv
dv/formal/progress/progress_formal.sv
