# =============================================================================
# progress.sby : DWRR progress proofs with two and three cells
# =============================================================================

[tasks]
prove_c2
prove_c3
cover_c2
cover_c3

[options]
prove_c2: mode prove
prove_c2: depth 10
prove_c3: mode prove
prove_c3: depth 10
cover_c2: mode cover
cover_c2: depth 50
cover_c3: mode cover
cover_c3: depth 50

[engines]
prove_c2: smtbmc bitwuzla
prove_c3: smtbmc bitwuzla
cover_c2: smtbmc yices
cover_c3: smtbmc yices

[script]
prove_c2: read_slang -G NumCells=2 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv progress_formal.sv --top progress_formal
prove_c3: read_slang -G NumCells=3 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv progress_formal.sv --top progress_formal
cover_c2: read_slang -G NumCells=2 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv progress_formal.sv --top progress_formal
cover_c3: read_slang -G NumCells=3 mzd_pkg.sv mzd_rr_arb.sv mzd_sched_dwrr.sv progress_formal.sv --top progress_formal
prep -top progress_formal

[files]
rtl/pkg/mzd_pkg.sv
rtl/common/mzd_rr_arb.sv
rtl/sched/mzd_sched_dwrr.sv
dv/formal/progress/progress_formal.sv
