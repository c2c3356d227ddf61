# =============================================================================
# unit.mk : build and run the LDPC decode path test
# =============================================================================

BUILD  ?= build/unit/ldpc_decode
PYTHON ?= python3
include dv/coverage/coverage.mk
JOBS   ?= $(shell nproc)

DECODE_RTL := $(shell grep -v '^\#' rtl/mzd_ldpc.f)
DECODE_TB  := dv/unit/ldpc_decode/tb_ldpc_decode.sv
DECODE_SVA := dv/formal/ldpc_banks/mzd_ldpc_banks_sva.sv \
              dv/formal/ldpc_core/mzd_ldpc_core_sva.sv \
              dv/formal/ldpc_egress/mzd_ldpc_egress_sva.sv
CASE_GEN   := dv/unit/ldpc_decode/gen_decode_cases.py dv/model/ldpc_model.py

# Coverage comes from the ZMAX 32 build, as for the core
VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
          -CFLAGS -O0

.PHONY: all run run-32 run-384
all: run
run: run-32 run-384

run-32: $(BUILD)/z32/Vtb_ldpc_decode $(BUILD)/cases32/blocks.txt
	$(BUILD)/z32/Vtb_ldpc_decode +verilator+rand+reset+2 +verilator+seed+8 +CASE_DIR=$(BUILD)/cases32 \
	    $(call coverage_file,ldpc_decode32)

run-384: $(BUILD)/z384/Vtb_ldpc_decode $(BUILD)/cases384/blocks.txt
	$(BUILD)/z384/Vtb_ldpc_decode +verilator+rand+reset+2 +verilator+seed+8 +CASE_DIR=$(BUILD)/cases384

$(BUILD)/cases%/blocks.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_decode/gen_decode_cases.py --zmax $* --out $(BUILD)/cases$*

$(BUILD)/z%/Vtb_ldpc_decode: $(DECODE_RTL) $(DECODE_TB) $(DECODE_SVA)
	mkdir -p $(@D)
	verilator $(VFLAGS) +define+LDPC_ZMAX=$* $(if $(filter 32,$*),$(COVERAGE_FLAGS)) \
	    --top-module tb_ldpc_decode -Mdir $(@D) -f rtl/mzd_ldpc.f $(DECODE_TB) $(DECODE_SVA) > $(@D)/build.log 2>&1 \
	    || (cat $(@D)/build.log; exit 1)
