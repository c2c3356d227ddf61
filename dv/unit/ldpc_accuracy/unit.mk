# =============================================================================
# unit.mk : build and run the LDPC accuracy test
# =============================================================================

BUILD  ?= build/unit/ldpc_accuracy
PYTHON ?= python3
include dv/coverage/coverage.mk
JOBS   ?= $(shell nproc)

ACC_RTL  := rtl/pkg/mzd_pkg.sv $(shell grep -v '^\#' rtl/mzd_ldpc.f)
ACC_TB   := dv/tb/mzd_axil_bfm.sv dv/unit/ldpc_top/tb_ldpc_cover.sv \
            dv/unit/ldpc_accuracy/tb_ldpc_accuracy.sv
CASE_GEN := dv/unit/ldpc_accuracy/gen_accuracy_cases.py dv/unit/ldpc_top/gen_top_cases.py \
            dv/unit/ldpc_decode/gen_decode_cases.py \
            dv/model/ldpc_accuracy.py dv/model/ldpc_batch.py dv/model/ldpc_float.py \
            dv/model/ldpc_model.py

# blocks of each middle point that the RTL runs
RTL_BLOCKS ?= 300

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-IMPURE -x-assign unique -x-initial unique \
          -CFLAGS -O1

.PHONY: all run gain1
all: run

run: $(BUILD)/z32/Vtb_ldpc_accuracy $(BUILD)/cases/codes.txt
	$(BUILD)/z32/Vtb_ldpc_accuracy +verilator+rand+reset+2 +verilator+seed+5 +CASE_DIR=$(BUILD)/cases \
	    $(call coverage_file,ldpc_accuracy)

# every point at the natural scaling, printed and not checked
gain1:
	$(PYTHON) dv/model/ldpc_accuracy.py --scaling gain1 --jobs $(JOBS)

$(BUILD)/cases/codes.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_accuracy/gen_accuracy_cases.py --out $(BUILD)/cases --rtl-blocks $(RTL_BLOCKS) \
	    --jobs $(JOBS)

$(BUILD)/ldpc_regs.svh: sw/include/mzd_ldpc_regs.h dv/unit/ldpc_top/ldpc_regs_sv.c
	mkdir -p $(BUILD)
	$(CC) -O1 -Wall -I sw/include dv/unit/ldpc_top/ldpc_regs_sv.c -o $(BUILD)/ldpc_regs_sv
	$(BUILD)/ldpc_regs_sv > $@

$(BUILD)/z32/Vtb_ldpc_accuracy: $(ACC_RTL) $(ACC_TB) $(BUILD)/ldpc_regs.svh
	mkdir -p $(@D)
	verilator $(VFLAGS) +define+LDPC_ZMAX=32 $(COVERAGE_FLAGS) +incdir+$(BUILD) \
	    --top-module tb_ldpc_accuracy -Mdir $(@D) $(ACC_RTL) $(ACC_TB) > $(@D)/build.log 2>&1 \
	    || (cat $(@D)/build.log; exit 1)
