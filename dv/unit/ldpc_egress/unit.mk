# =============================================================================
# unit.mk : build and run the LDPC output unit test
# =============================================================================

BUILD  ?= build/unit/ldpc_egress
PYTHON ?= python3
include dv/coverage/coverage.mk
JOBS   ?= $(shell nproc)

EGRESS_RTL := rtl/ldpc/mzd_ldpc_pkg.sv \
              rtl/common/mzd_fifo.sv \
              rtl/common/mzd_ram_sp.sv \
              rtl/common/mzd_ram_1r1w.sv \
              rtl/ldpc/mzd_ldpc_shift.sv \
              rtl/ldpc/mzd_ldpc_walk.sv \
              rtl/ldpc/mzd_ldpc_k0.sv \
              rtl/ldpc/mzd_ldpc_crc.sv \
              rtl/ldpc/mzd_ldpc_egress.sv
EGRESS_TB  := dv/unit/ldpc_egress/tb_ldpc_egress.sv
EGRESS_SVA := dv/formal/ldpc_egress/mzd_ldpc_egress_sva.sv
CASE_GEN   := dv/unit/ldpc_egress/gen_egress_cases.py dv/unit/ldpc_ratedm/gen_ratedm_cases.py \
              dv/model/ldpc_model.py

# Coverage comes from the ZMAX 32 build, as for the core
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
          -CFLAGS -O0

.PHONY: all run run-32 run-384
all: run
run: run-32 run-384

run-32: $(BUILD)/z32/Vtb_ldpc_egress $(BUILD)/cases32/blocks.txt
	$(BUILD)/z32/Vtb_ldpc_egress +verilator+rand+reset+2 +verilator+seed+6 +CASE_DIR=$(BUILD)/cases32 \
	    $(call coverage_file,ldpc_egress32)

run-384: $(BUILD)/z384/Vtb_ldpc_egress $(BUILD)/cases384/blocks.txt
	$(BUILD)/z384/Vtb_ldpc_egress +verilator+rand+reset+2 +verilator+seed+6 +CASE_DIR=$(BUILD)/cases384

$(BUILD)/cases%/blocks.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_egress/gen_egress_cases.py --zmax $* --out $(BUILD)/cases$*

$(BUILD)/z%/Vtb_ldpc_egress: $(EGRESS_RTL) $(EGRESS_TB) $(EGRESS_SVA)
	mkdir -p $(@D)
	verilator $(VFLAGS) +define+LDPC_ZMAX=$* $(if $(filter 32,$*),$(COVERAGE_FLAGS)) \
	    --top-module tb_ldpc_egress -Mdir $(@D) $(EGRESS_RTL) $(EGRESS_TB) $(EGRESS_SVA) > $(@D)/build.log 2>&1 \
	    || (cat $(@D)/build.log; exit 1)
