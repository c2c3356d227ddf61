# =============================================================================
# unit.mk : build and run the LDPC core and shifter unit tests
# =============================================================================

BUILD  ?= build/unit/ldpc_core
PYTHON ?= python3
include dv/coverage/coverage.mk
JOBS   ?= $(shell nproc)

CORE_RTL := rtl/ldpc/mzd_ldpc_pkg.sv \
            rtl/common/mzd_fifo.sv \
            rtl/common/mzd_ram_sp.sv \
            rtl/common/mzd_ram_1r1w.sv \
            rtl/ldpc/mzd_ldpc_bg_rom.sv \
            rtl/ldpc/mzd_ldpc_shift.sv \
            rtl/ldpc/mzd_ldpc_rotate.sv \
            rtl/ldpc/mzd_ldpc_cnu.sv \
            rtl/ldpc/mzd_ldpc_seq.sv \
            rtl/ldpc/mzd_ldpc_core.sv
CORE_TB  := dv/unit/ldpc_core/tb_ldpc_core.sv
CORE_SVA := dv/formal/ldpc_core/mzd_ldpc_core_sva.sv
CASE_GEN := dv/unit/ldpc_core/gen_core_cases.py dv/model/ldpc_model.py rtl/ldpc/mzd_ldpc_bg_rom.sv

# The lanes make the C++ large and the runs are short, so it builds at -O0.
# Coverage comes from the ZMAX 32 build: with 384 lanes the instrumented
# build takes longer than a quarter of an hour.
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
          -CFLAGS -O0

.PHONY: all run run-core run-core32 run-shift
all: run
run: run-shift run-core32 run-core

run-core: $(BUILD)/core384/Vtb_ldpc_core $(BUILD)/cases384/blocks.txt
	$(BUILD)/core384/Vtb_ldpc_core +verilator+rand+reset+2 +verilator+seed+9 +CASE_DIR=$(BUILD)/cases384

run-core32: $(BUILD)/core32/Vtb_ldpc_core $(BUILD)/cases32/blocks.txt
	$(BUILD)/core32/Vtb_ldpc_core +verilator+rand+reset+2 +verilator+seed+9 +CASE_DIR=$(BUILD)/cases32 \
	    $(call coverage_file,ldpc_core32)

run-shift: $(BUILD)/shift/Vtb_ldpc_shift
	$(BUILD)/shift/Vtb_ldpc_shift +verilator+rand+reset+2

$(BUILD)/cases%/blocks.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_core/gen_core_cases.py --zmax $* --out $(BUILD)/cases$*

$(BUILD)/core384/Vtb_ldpc_core: $(CORE_RTL) $(CORE_TB) $(CORE_SVA)
	mkdir -p $(@D)
	verilator $(VFLAGS) +define+LDPC_ZMAX=384 --top-module tb_ldpc_core -Mdir $(@D) $(CORE_RTL) \
	    $(CORE_TB) $(CORE_SVA) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

$(BUILD)/core32/Vtb_ldpc_core: $(CORE_RTL) $(CORE_TB) $(CORE_SVA)
	mkdir -p $(@D)
	verilator $(VFLAGS) +define+LDPC_ZMAX=32 $(COVERAGE_FLAGS) --top-module tb_ldpc_core -Mdir $(@D) \
	    $(CORE_RTL) $(CORE_TB) $(CORE_SVA) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

SHIFT_RTL := rtl/ldpc/mzd_ldpc_shift.sv rtl/ldpc/mzd_ldpc_rotate.sv
SHIFT_TB  := dv/unit/ldpc_core/tb_ldpc_shift.sv

$(BUILD)/shift/Vtb_ldpc_shift: $(SHIFT_RTL) $(SHIFT_TB)
	mkdir -p $(@D)
	verilator $(VFLAGS) +define+LDPC_ZMAX=384 --top-module tb_ldpc_shift -Mdir $(@D) \
	    $(SHIFT_RTL) $(SHIFT_TB) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
