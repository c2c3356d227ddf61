# =============================================================================
# unit.mk : build and run the mzd_llr unit test
# =============================================================================

BUILD ?= build/unit/llr
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)

LLR_RTL := rtl/pkg/mzd_pkg.sv \
           rtl/common/mzd_fifo.sv \
           rtl/common/mzd_ram_sp.sv \
           rtl/llr/mzd_llr_calc.sv \
           rtl/llr/mzd_llr_buffer.sv \
           rtl/llr/mzd_llr_drain.sv \
           rtl/llr/mzd_llr.sv
LLR_TB  := dv/unit/llr/tb_mzd_llr.sv \
           dv/formal/llr/mzd_llr_drain_sva.sv \
           dv/formal/llr/mzd_llr_sva.sv
LLR_GEN := dv/unit/llr/gen_llr_vectors.py

VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal \
                   -x-assign unique -x-initial unique -CFLAGS -O0 $(COVERAGE_FLAGS)

.PHONY: all run
all: run

# K_MAX 32 (four candidate lanes) and the default K_MAX 16 (two lanes)
LLR_KMAX := 32 16


$(BUILD)/k%/vec/counts.hex: $(LLR_GEN)
	mkdir -p $(BUILD)/k$*/vec
	python3 $(LLR_GEN) --out $(BUILD)/k$*/vec --seed 20240611 --kmax $*

$(BUILD)/k%/obj/Vtb_mzd_llr: $(LLR_RTL) $(LLR_TB)
	mkdir -p $(BUILD)/k$*/obj
	verilator $(VERILATOR_FLAGS) -Wno-lint -Wno-style --top-module tb_mzd_llr \
	  +define+TB_KMAX=$* -Mdir $(BUILD)/k$*/obj $(LLR_RTL) $(LLR_TB) \
	  > $(BUILD)/k$*/verilator.log 2>&1 || (cat $(BUILD)/k$*/verilator.log; exit 1)

run_k%: $(BUILD)/k%/vec/counts.hex $(BUILD)/k%/obj/Vtb_mzd_llr
	@echo "mzd_llr unit test, K_MAX $*"
	$(BUILD)/k$*/obj/Vtb_mzd_llr +verilator+rand+reset+2 +vec_dir=$(BUILD)/k$*/vec \
	  $(call coverage_file,llr_k$*) \
	  > $(BUILD)/k$*/run.log 2>&1; status=$$?; cat $(BUILD)/k$*/run.log; exit $$status

# a ring change on an enabled cell must stop the simulation at a_ring_stable
run_ring_guard: $(BUILD)/k16/vec/counts.hex $(BUILD)/k16/obj/Vtb_mzd_llr
	@echo "mzd_llr unit test, ring change on an enabled cell"
	! $(BUILD)/k16/obj/Vtb_mzd_llr +verilator+rand+reset+2 +vec_dir=$(BUILD)/k16/vec \
	  +ring_violation > $(BUILD)/ring_guard.log 2>&1
	grep -q "a_ring_stable" $(BUILD)/ring_guard.log
	@echo "PASS llr_ring_guard"

run: $(LLR_KMAX:%=run_k%) run_ring_guard

# keep vectors and binaries that pattern rules made along the way
.SECONDARY:
