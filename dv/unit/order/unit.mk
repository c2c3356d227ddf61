# =============================================================================
# unit.mk : mzd_order unit test
# =============================================================================

BUILD   ?= build/unit/order
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)
PYTHON  ?= python3
FIXTURE := dv/tests/fixtures/worked_example.json

RTL := rtl/pkg/mzd_pkg.sv \
       rtl/common/mzd_fifo.sv \
       rtl/engine/mzd_order_pkg.sv \
       rtl/engine/mzd_order_ctx.sv \
       rtl/engine/mzd_order_beats.sv \
       rtl/engine/mzd_order_mf.sv \
       rtl/engine/mzd_order_mmse.sv \
       rtl/engine/mzd_order_slice.sv \
       rtl/engine/mzd_order_rank.sv \
       rtl/engine/mzd_order.sv
TB  := dv/unit/order/tb_order.sv
SIM := $(BUILD)/obj/Vtb_order

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
          -CFLAGS -O0 $(COVERAGE_FLAGS) --top-module tb_order -Mdir $(BUILD)/obj

.PHONY: all run run-printed vectors

all: run

vectors:
	mkdir -p $(BUILD)
	$(PYTHON) dv/unit/order/gen_order.py --out $(BUILD) --fixture $(FIXTURE)

$(SIM): $(RTL) $(TB)
	mkdir -p $(BUILD)
	verilator $(VFLAGS) $(RTL) $(TB) > $(BUILD)/verilator.log 2>&1 || (cat $(BUILD)/verilator.log; exit 1)

run: vectors $(SIM)
	$(SIM) +verilator+rand+reset+2 +stim=$(BUILD)/order_main.txt $(call coverage_file,order)

# The worked example with H and y exactly as printed runs on its own, so that
# its result stands apart from the corrected example.
run-printed: vectors $(SIM)
	$(SIM) +verilator+rand+reset+2 +stim=$(BUILD)/order_printed.txt $(call coverage_file,order_printed)
