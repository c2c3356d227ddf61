# =============================================================================
# unit.mk : build and run the mzd_sched unit test
# =============================================================================

BUILD ?= build/unit/sched
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)

SCHED_RTL := rtl/pkg/mzd_pkg.sv \
             rtl/common/mzd_fifo.sv \
             rtl/common/mzd_ram_sp.sv \
             rtl/common/mzd_rr_arb.sv \
             rtl/sched/mzd_sched_ctx_ram.sv \
             rtl/sched/mzd_sched_slots.sv \
             rtl/sched/mzd_sched_dwrr.sv \
             rtl/sched/mzd_sched_retire.sv \
             rtl/sched/mzd_sched_stream.sv \
             rtl/sched/mzd_sched.sv
SCHED_TB  := dv/unit/sched/tb_mzd_sched.sv \
             dv/formal/fifo/mzd_fifo_sva.sv \
             dv/formal/sched/mzd_sched_sva.sv \
             dv/formal/progress/mzd_progress_sva.sv \
             dv/formal/sched_retire/mzd_sched_retire_sva.sv \
             dv/formal/sched_stream/mzd_sched_stream_sva.sv \
             dv/formal/sched_slots/mzd_sched_slots_sva.sv

.PHONY: all run run-fairness run-fairness-mixed
all: run

# The fairness runs build in their own folders because the test list starts
# them alongside the main run.
$(BUILD)/obj/Vtb_mzd_sched $(BUILD)/fairness/obj/Vtb_mzd_sched $(BUILD)/mixed/obj/Vtb_mzd_sched: \
    $(SCHED_RTL) $(SCHED_TB) \
    dv/unit/sched/tb_mzd_sched_tests.svh
	mkdir -p $(@D)
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
	  -CFLAGS -O0 $(COVERAGE_FLAGS) -Idv/unit/sched --top-module tb_mzd_sched -Mdir $(@D) $(SCHED_RTL) $(SCHED_TB)

run: $(BUILD)/obj/Vtb_mzd_sched
	$(BUILD)/obj/Vtb_mzd_sched +verilator+rand+reset+2 $(call coverage_file,sched)

run-fairness: $(BUILD)/fairness/obj/Vtb_mzd_sched
	$(BUILD)/fairness/obj/Vtb_mzd_sched +verilator+rand+reset+2 +fairness $(call coverage_file,sched_fairness)

run-fairness-mixed: $(BUILD)/mixed/obj/Vtb_mzd_sched
	$(BUILD)/mixed/obj/Vtb_mzd_sched +verilator+rand+reset+2 +fairness_mixed $(call coverage_file,sched_fairness_mixed)
