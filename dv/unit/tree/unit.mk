# =============================================================================
# unit.mk : K-best search testbench at k_max 16, 32 and 4
# =============================================================================
BUILD  ?= build/unit/tree
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)
PYTHON ?= python3
KMAXES := 16 32 4

RTL := rtl/pkg/mzd_pkg.sv rtl/common/mzd_fifo.sv rtl/engine/mzd_tree_pkg.sv \
       rtl/engine/mzd_tree_coef.sv rtl/engine/mzd_tree_lanes.sv rtl/engine/mzd_tree_sort.sv rtl/engine/mzd_tree_merge.sv \
       rtl/engine/mzd_tree_stage.sv rtl/engine/mzd_tree.sv
TB  := dv/unit/tree/tb_tree.sv
GEN := dv/unit/tree/gen_tree.py dv/unit/tree/tree_model.py

VFLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
          -CFLAGS -O0 --top-module tb_tree $(COVERAGE_FLAGS)

.PHONY: run
run: $(foreach k,$(KMAXES),run-k$(k))

run-k%: $(BUILD)/k%/obj/Vtb_tree $(BUILD)/k%/vectors/counts.txt
	$(BUILD)/k$*/obj/Vtb_tree +verilator+rand+reset+2 +dir=$(BUILD)/k$*/vectors \
	  $(call coverage_file,tree_k$*)

$(BUILD)/k%/vectors/counts.txt: $(GEN)
	mkdir -p $(BUILD)/k$*/vectors
	$(PYTHON) dv/unit/tree/gen_tree.py --kmax $* --out $(BUILD)/k$*/vectors

$(BUILD)/k%/obj/Vtb_tree: $(RTL) $(TB)
	mkdir -p $(BUILD)/k$*/obj
	verilator $(VFLAGS) -GKMax=$* -Mdir $(BUILD)/k$*/obj -o Vtb_tree $(RTL) $(TB) \
	  >$(BUILD)/k$*/obj/build.log 2>&1 || (cat $(BUILD)/k$*/obj/build.log; exit 1)
