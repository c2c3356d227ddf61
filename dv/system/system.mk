# =============================================================================
# system.mk : detector and LDPC decoder in a closed loop
# =============================================================================

BUILD  ?= build/system
TEST   ?= loop
PYTHON ?= python3
JOBS   ?= $(shell nproc)
include dv/coverage/coverage.mk

# The design compiles at -O1, which takes about 60 % of the compile time of -O2.
ZMAX   ?= 384
OPT    ?= -O1

# Coverage leaves the decoder out, whose data comes from its ZMAX 32 unit
# builds, because its instrumented ZMAX 384 build takes over a quarter hour.
ifeq ($(COVERAGE),1)
COVERAGE_FLAGS += dv/system/loop_coverage.vlt
endif

# Same compile set-up as the top-level testbench: no inlining, out-of-line
# bus tasks, testbench files at -O0 (see system_opt.mk).
VERILATOR_FLAGS = --cc --exe --main --timing --assert -Wno-fatal -Wno-IMPURE \
                  -x-assign unique -x-initial unique --top-module tb_loop \
                  --timescale 1ns/1ps +incdir+dv/tb -fno-inline --output-groups 0 \
                  +define+LDPC_ZMAX=$(ZMAX) $(COVERAGE_FLAGS)

TB_SOURCES = dv/tb/mzd_axis_src_bfm.sv \
             dv/tb/mzd_axis_sink_bfm.sv \
             dv/tb/mzd_axil_bfm.sv \
             dv/system/tb_loop.sv

# both file lists hold the common units, which are read once
RTL_SOURCES = $(shell cat rtl/mzd.f rtl/mzd_ldpc.f | grep -v '^\#' | awk '!seen[$$0]++')

SIM      = $(BUILD)/obj/Vtb_loop
CASE_DIR = $(BUILD)/cases/$(TEST)
CASE_GEN = dv/system/loop_cases.py dv/system/loop_glue.py dv/model/mzd_model.py \
           dv/model/mzd_cases.py dv/model/ldpc_model.py
GEN_JOBS ?= $(JOBS)

.PHONY: run build cases check-test

check-test:
	@test "$(TEST)" = loop || { echo "FAIL unknown system test $(TEST)"; exit 1; }

# The stimulus and the composed models are written while the simulation
# builds, on one process so that the compile keeps its jobs.
run: check-test
	mkdir -p $(BUILD)
	$(MAKE) -f dv/system/system.mk GEN_JOBS=1 cases >$(BUILD)/cases.log 2>&1 & cases=$$!; \
	$(MAKE) -f dv/system/system.mk build; built=$$?; \
	wait $$cases; generated=$$?; cat $(BUILD)/cases.log; \
	test $$built = 0 -a $$generated = 0
	$(SIM) +verilator+rand+reset+2 +verilator+seed+1 +CASE_DIR=$(CASE_DIR) \
	    $(call coverage_file,$(TEST)) | tee $(BUILD)/sim.log
	grep -q '^SIM-DONE' $(BUILD)/sim.log
	$(PYTHON) dv/system/loop_score.py --dir $(CASE_DIR) --jobs $(JOBS)

build: $(SIM)

cases: $(CASE_DIR)/loop_cfg.txt

$(CASE_DIR)/loop_cfg.txt: $(CASE_GEN)
	$(PYTHON) dv/system/loop_cases.py --out $(CASE_DIR) --jobs $(GEN_JOBS)

$(SIM): $(TB_SOURCES) rtl/mzd.f rtl/mzd_ldpc.f $(RTL_SOURCES) dv/system/system_opt.mk \
        dv/system/loop_coverage.vlt
	mkdir -p $(BUILD)/obj
	verilator $(VERILATOR_FLAGS) $(RTL_SOURCES) $(TB_SOURCES) -Mdir $(BUILD)/obj -o Vtb_loop
	$(MAKE) -C $(BUILD)/obj -j $(JOBS) -f Vtb_loop.mk -f $(CURDIR)/dv/system/system_opt.mk \
	    OPT_FAST=$(OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(OPT) VM_PARALLEL_BUILDS=1 Vtb_loop
