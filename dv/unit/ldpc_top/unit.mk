# =============================================================================
# unit.mk : build and run the LDPC decoder top-level test
# =============================================================================

BUILD  ?= build/unit/ldpc_top
PYTHON ?= python3
include dv/coverage/coverage.mk
JOBS   ?= $(shell nproc)

TOP_RTL  := $(shell grep -v '^\#' rtl/mzd_ldpc.f)
# the bus model is shared with the detector and takes its widths from mzd_pkg
TOP_TB   := rtl/pkg/mzd_pkg.sv dv/tb/mzd_axil_bfm.sv dv/tb/tb_axil_timing.sv \
            dv/unit/ldpc_top/tb_ldpc_cover.sv dv/unit/ldpc_top/tb_ldpc_top.sv
MACRO_MODELS := $(wildcard dv/models/*.sv)
CASE_GEN := dv/unit/ldpc_top/gen_top_cases.py dv/unit/ldpc_decode/gen_decode_cases.py \
            dv/model/ldpc_model.py

# Coverage comes from the ZMAX 32 build, as for the core
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-IMPURE -x-assign unique \
          -x-initial unique -CFLAGS -O0

.PHONY: all run run-32 run-384 run-wstrb run-bus run-macros run-macros-384 run-regs
all: run
run: run-32 run-384 run-wstrb run-bus run-macros

run-32: $(BUILD)/z32/Vtb_ldpc_top $(BUILD)/cases32/packets.txt
	$(BUILD)/z32/Vtb_ldpc_top +verilator+rand+reset+2 +verilator+seed+12 +CASE_DIR=$(BUILD)/cases32 \
	    $(call coverage_file,ldpc_top32)

run-384: $(BUILD)/z384/Vtb_ldpc_top $(BUILD)/cases384/packets.txt
	$(BUILD)/z384/Vtb_ldpc_top +verilator+rand+reset+2 +verilator+seed+12 +CASE_DIR=$(BUILD)/cases384

run-wstrb: $(BUILD)/z32/Vtb_ldpc_top
	$(BUILD)/z32/Vtb_ldpc_top +verilator+rand+reset+2 +verilator+seed+12 +TEST=partial_writes \
	    $(call coverage_file,ldpc_top_wstrb)

# register port inputs driven at falling edges, with held responses
run-bus: $(BUILD)/z32/Vtb_ldpc_top
	$(BUILD)/z32/Vtb_ldpc_top +verilator+rand+reset+2 +verilator+seed+12 +TEST=bus_timing \
	    $(call coverage_file,ldpc_top_bus)

# register port timing and access order, a test of its own in make test
run-regs: $(BUILD)/z32/Vtb_ldpc_top
	$(BUILD)/z32/Vtb_ldpc_top +verilator+rand+reset+2 +verilator+seed+12 +TEST=regs_no_comb_path \
	    $(call coverage_file,ldpc_top_regs)

# the ASAP7 macro tiling of the RAM wrappers, on the macro models
run-macros: $(BUILD)/m32/Vtb_ldpc_top $(BUILD)/cases32/packets.txt
	$(BUILD)/m32/Vtb_ldpc_top +verilator+rand+reset+2 +verilator+seed+12 +CASE_DIR=$(BUILD)/cases32

run-macros-384: $(BUILD)/m384/Vtb_ldpc_top $(BUILD)/cases384/packets.txt
	$(BUILD)/m384/Vtb_ldpc_top +verilator+rand+reset+2 +verilator+seed+12 +CASE_DIR=$(BUILD)/cases384

$(BUILD)/cases%/packets.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_top/gen_top_cases.py --zmax $* --out $(BUILD)/cases$*

# the register header compiled into the testbench's constants, once per build folder
.PRECIOUS: $(BUILD)/%/ldpc_regs.svh
$(BUILD)/%/ldpc_regs.svh: sw/include/mzd_ldpc_regs.h dv/unit/ldpc_top/ldpc_regs_sv.c
	mkdir -p $(@D)
	$(CC) -O1 -Wall -I sw/include dv/unit/ldpc_top/ldpc_regs_sv.c -o $(@D)/ldpc_regs_sv
	$(@D)/ldpc_regs_sv > $@

# the second argument is extra flags and sources, and a build with them takes no coverage
build_top = verilator $(VFLAGS) +define+LDPC_ZMAX=$(1) $(if $(filter 32,$(1)),$(if $(2),,$(COVERAGE_FLAGS))) \
            +incdir+$(@D) --top-module tb_ldpc_top -Mdir $(@D) -f rtl/mzd_ldpc.f $(2) $(TOP_TB) \
            > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(BUILD)/z%/Vtb_ldpc_top: $(TOP_RTL) $(TOP_TB) $(BUILD)/z%/ldpc_regs.svh
	mkdir -p $(@D)
	$(call build_top,$*)

# The macro builds take a time unit of 1 ns, because the testbench sets none
# and the 0.218 ns read delay of the models must fall well inside its clock
# period of two units.
$(BUILD)/m%/Vtb_ldpc_top: $(TOP_RTL) $(TOP_TB) $(MACRO_MODELS) $(BUILD)/m%/ldpc_regs.svh
	mkdir -p $(@D)
	$(call build_top,$*,--timescale 1ns/1ps +define+MZD_ASAP7_MACROS $(MACRO_MODELS))
