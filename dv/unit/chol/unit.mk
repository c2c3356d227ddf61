# =============================================================================
# unit.mk : Cholesky unit testbench against numpy.linalg
# =============================================================================
BUILD ?= build/unit/chol
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)
SRCS  := rtl/pkg/mzd_pkg.sv rtl/common/mzd_fifo.sv \
         rtl/engine/mzd_chol_pkg.sv \
         rtl/engine/mzd_chol_rsqrt_rom.sv rtl/engine/mzd_chol_rsqrt.sv \
         rtl/engine/mzd_chol_upd.sv \
         rtl/engine/mzd_chol_scl.sv rtl/engine/mzd_chol_column.sv \
         rtl/engine/mzd_chol_subst.sv rtl/engine/mzd_chol.sv \
         dv/unit/chol/tb_chol.sv

.PHONY: run
run: $(BUILD)/Vtb_chol $(BUILD)/chol_tests.txt
	$(BUILD)/Vtb_chol +verilator+rand+reset+2 +verilator+seed+11 +build=$(BUILD) \
	  $(call coverage_file,chol)

$(BUILD)/chol_tests.txt: dv/unit/chol/gen_chol.py
	mkdir -p $(BUILD)
	python3 dv/unit/chol/gen_chol.py $(BUILD)

$(BUILD)/Vtb_chol: $(SRCS)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
	  $(COVERAGE_FLAGS) --top-module tb_chol -Mdir $(BUILD) -o Vtb_chol $(SRCS) >$(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)
