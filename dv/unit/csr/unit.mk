# =============================================================================
# unit.mk : register block testbench
# =============================================================================
BUILD ?= build/unit/csr
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)
CC    ?= cc
SRCS  := rtl/pkg/mzd_pkg.sv rtl/csr/mzd_csr.sv dv/unit/csr/tb_csr.sv

.PHONY: run
run: $(BUILD)/Vtb_csr
	$(BUILD)/Vtb_csr +verilator+rand+reset+2 +verilator+seed+7 $(call coverage_file,csr)

# the testbench takes its register map from the software header
$(BUILD)/mzd_regs.svh: sw/include/mzd_regs.h dv/unit/csr/mzd_regs_sv.c
	mkdir -p $(BUILD)
	$(CC) -O1 -Wall -I sw/include dv/unit/csr/mzd_regs_sv.c -o $(BUILD)/mzd_regs_sv
	$(BUILD)/mzd_regs_sv > $@

# IMPURE: the out-of-line bus tasks drive the testbench request
$(BUILD)/Vtb_csr: $(SRCS) $(BUILD)/mzd_regs.svh
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-IMPURE -x-assign unique -x-initial unique \
	  -CFLAGS -O0 $(COVERAGE_FLAGS) +incdir+$(BUILD) --top-module tb_csr -Mdir $(BUILD) -o Vtb_csr $(SRCS) >$(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)
