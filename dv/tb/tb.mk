# =============================================================================
# tb.mk : build and run one top-level test
# =============================================================================

BUILD  ?= build/tb
TEST   ?= smoke_qpsk
SEED   ?= 1
FLIST  ?= rtl/mzd.f
PYTHON ?= python3
include dv/coverage/coverage.mk

# Modules are not inlined, so the engines and level stages share their code.
# The bus and record-check tasks stay out of line (IMPURE), because Verilator
# otherwise copies them into every call and the C++ grows past 400 MB.
VERILATOR_FLAGS = --cc --exe --main --timing --assert -Wno-fatal -Wno-IMPURE \
                  -x-assign unique -x-initial unique --top-module tb_top \
                  --timescale 1ns/1ps +incdir+dv/tb -fno-inline --output-groups 0 \
                  $(COVERAGE_FLAGS)
JOBS ?= $(shell nproc)
# The design builds at -O1, which compiles its largest file in a third of the
# time of -O2. The fairness test took as much CPU time at -O1 as at -O2.
TB_OPT ?= -O1

TB_SOURCES = dv/tb/mzd_axis_src_bfm.sv \
             dv/tb/tb_cover.sv \
             dv/tb/mzd_axis_sink_bfm.sv \
             dv/tb/mzd_axil_bfm.sv \
             dv/tb/tb_axil_timing.sv \
             dv/tb/tb_idle_monitor.sv \
             dv/tb/tb_top.sv

TB_INCLUDES = dv/tb/tb_tests_multi.svh \
              dv/tb/tb_tests_fault.svh \
              dv/tb/tb_tests_cover.svh \
              dv/tb/tb_tests_range.svh \
              dv/tb/tb_tests_regs.svh

# multi-cell, recovery and measurement tests
MULTI_TESTS = multi_cell isolation_stall isolation_overrun flush_reenable reconfig \
              reset_midtraffic throughput_64qam throughput_one_cell_tile32 fairness \
              fairness_rate_window start_latency start_latency_small_tiles \
              weight_change isolation_format isolation_pivot order_256qam flush_credit_hold \
              prep_bound_cell fairness_paced_tile32 fairness_paced_tile33 fairness_paced_tile16 \
              fairness_paced_mixed fairness_paced_mixed_prep fairness_paced_startup

# A build corner is CELLS_NRMAX_KMAX_ENGINES, such as CORNER=1_4_4_1
CORNER ?=
ifneq ($(CORNER),)
CORNER_VALUES    = $(subst _, ,$(CORNER))
VERILATOR_FLAGS += +define+MZD_CORNER +define+MZD_CELLS=$(word 1,$(CORNER_VALUES)) \
                   +define+MZD_NR_MAX=$(word 2,$(CORNER_VALUES)) \
                   +define+MZD_K_MAX=$(word 3,$(CORNER_VALUES)) \
                   +define+MZD_ENGINES=$(word 4,$(CORNER_VALUES))
endif

# MACROS=1 builds the RAM wrappers from the ASAP7 macro models
MACROS ?= 0
ifeq ($(MACROS),1)
VERILATOR_FLAGS += +define+MZD_ASAP7_MACROS $(wildcard dv/models/*.sv)
endif

SIM      = $(BUILD)/obj/Vtb_top
CASE_DIR = $(BUILD)/cases/$(TEST)

.PHONY: run build cases accuracy multi

run: $(SIM) cases
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +TEST=$(TEST) +SEED=$(SEED) \
	    +CASE_DIR=$(CASE_DIR) $(call coverage_file,$(TEST))

build: $(SIM)

$(SIM): $(TB_SOURCES) $(TB_INCLUDES) $(FLIST) $(shell sed -n 's/^\([^-+#].*\.sv\)$$/\1/p' $(FLIST) 2>/dev/null)
	mkdir -p $(BUILD)/obj
	verilator $(VERILATOR_FLAGS) -f $(FLIST) $(TB_SOURCES) -Mdir $(BUILD)/obj -o Vtb_top
	$(MAKE) -C $(BUILD)/obj -j $(JOBS) -f Vtb_top.mk -f $(CURDIR)/dv/tb/tb_opt.mk \
	    OPT_FAST=$(TB_OPT) OPT_SLOW=-O0 OPT_GLOBAL=-O2 VM_PARALLEL_BUILDS=1 Vtb_top

# tests of the register port alone
CASELESS_TESTS = regs_no_comb_path

cases:
ifeq ($(filter $(TEST),$(CASELESS_TESTS)),)
	$(PYTHON) dv/model/mzd_cases.py --case $(TEST) --out $(CASE_DIR)
endif

# accuracy_<mod> tests dump the records that this target scores
accuracy: run
	$(PYTHON) dv/model/mzd_accuracy.py --case $(TEST) --dir $(CASE_DIR)

# every multi-cell test in turn, each with its own case directory
multi:
	status=0; for t in $(MULTI_TESTS); do \
	    $(MAKE) -f dv/tb/tb.mk BUILD=$(BUILD) FLIST=$(FLIST) TEST=$$t run || status=1; \
	done; exit $$status
