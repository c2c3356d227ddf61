rtl/pkg/mzd_pkg.sv
rtl/engine/mzd_order_pkg.sv
rtl/engine/mzd_chol_pkg.sv
rtl/engine/mzd_tree_pkg.sv
rtl/prep/mzd_prep_pkg.sv
rtl/common/mzd_fifo.sv
rtl/common/mzd_ram_sp.sv
rtl/common/mzd_rst_sync.sv
rtl/common/mzd_rr_arb.sv
rtl/csr/mzd_csr.sv
rtl/ingress/mzd_ingress_hdr_decode.sv
rtl/ingress/mzd_ingress_header.sv
rtl/ingress/mzd_ingress_cell.sv
rtl/ingress/mzd_ingress_credit.sv
rtl/ingress/mzd_ingress_banks.sv
rtl/ingress/mzd_ingress_rdport.sv
rtl/ingress/mzd_ingress.sv
rtl/sched/mzd_sched_ctx_ram.sv
rtl/sched/mzd_sched_slots.sv
rtl/sched/mzd_sched_dwrr.sv
rtl/sched/mzd_sched_retire.sv
rtl/sched/mzd_sched_stream.sv
rtl/sched/mzd_sched.sv
rtl/prep/mzd_prep_seed_rom.sv
rtl/prep/mzd_prep_prog_rom.sv
rtl/prep/mzd_prep_mul.sv
rtl/prep/mzd_prep_recip.sv
rtl/prep/mzd_prep_gram.sv
rtl/prep/mzd_prep_solve.sv
rtl/prep/mzd_prep.sv
rtl/engine/mzd_order_ctx.sv
rtl/engine/mzd_order_beats.sv
rtl/engine/mzd_order_mf.sv
rtl/engine/mzd_order_mmse.sv
rtl/engine/mzd_order_slice.sv
rtl/engine/mzd_order_rank.sv
rtl/engine/mzd_order.sv
rtl/engine/mzd_chol_rsqrt_rom.sv
rtl/engine/mzd_chol_rsqrt.sv
rtl/engine/mzd_chol_upd.sv
rtl/engine/mzd_chol_scl.sv
rtl/engine/mzd_chol_column.sv
rtl/engine/mzd_chol_subst.sv
rtl/engine/mzd_chol.sv
rtl/engine/mzd_tree_coef.sv
rtl/engine/mzd_tree_lanes.sv
rtl/engine/mzd_tree_sort.sv
rtl/engine/mzd_tree_merge.sv
rtl/engine/mzd_tree_stage.sv
rtl/engine/mzd_tree.sv
rtl/engine/mzd_engine.sv
rtl/llr/mzd_llr_calc.sv
rtl/llr/mzd_llr_buffer.sv
rtl/llr/mzd_llr_drain.sv
rtl/llr/mzd_llr.sv
rtl/top/mzd_top.sv
