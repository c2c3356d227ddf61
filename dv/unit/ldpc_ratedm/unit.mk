# =============================================================================
# unit.mk : build and run the LDPC rate recovery unit test
# =============================================================================

BUILD  ?= build/unit/ldpc_ratedm
PYTHON ?= python3
include dv/coverage/coverage.mk
JOBS   ?= $(shell nproc)

RATEDM_RTL := rtl/ldpc/mzd_ldpc_pkg.sv \
              rtl/common/mzd_ram_sp.sv \
              rtl/common/mzd_ram_1r1w.sv \
              rtl/ldpc/mzd_ldpc_shift.sv \
              rtl/ldpc/mzd_ldpc_walk.sv \
              rtl/ldpc/mzd_ldpc_k0.sv \
              rtl/ldpc/mzd_ldpc_ratedm.sv
RATEDM_TB  := dv/unit/ldpc_ratedm/tb_ldpc_ratedm.sv
CASE_GEN   := dv/unit/ldpc_ratedm/gen_ratedm_cases.py dv/model/ldpc_model.py

# Coverage comes from the ZMAX 32 build, as for the core
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
          -CFLAGS -O0

.PHONY: all run run-32 run-384
all: run
run: run-32 run-384

run-32: $(BUILD)/z32/Vtb_ldpc_ratedm $(BUILD)/cases32/blocks.txt
	$(BUILD)/z32/Vtb_ldpc_ratedm +verilator+rand+reset+2 +verilator+seed+4 +CASE_DIR=$(BUILD)/cases32 \
	    $(call coverage_file,ldpc_ratedm32)

run-384: $(BUILD)/z384/Vtb_ldpc_ratedm $(BUILD)/cases384/blocks.txt
	$(BUILD)/z384/Vtb_ldpc_ratedm +verilator+rand+reset+2 +verilator+seed+4 +CASE_DIR=$(BUILD)/cases384

$(BUILD)/cases%/blocks.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_ratedm/gen_ratedm_cases.py --zmax $* --out $(BUILD)/cases$*

$(BUILD)/z%/Vtb_ldpc_ratedm: $(RATEDM_RTL) $(RATEDM_TB)
	mkdir -p $(@D)
	verilator $(VFLAGS) +define+LDPC_ZMAX=$* $(if $(filter 32,$*),$(COVERAGE_FLAGS)) \
	    --top-module tb_ldpc_ratedm -Mdir $(@D) $(RATEDM_RTL) $(RATEDM_TB) > $(@D)/build.log 2>&1 \
	    || (cat $(@D)/build.log; exit 1)
