# =============================================================================
# tb.mk : build and run one top-level test
# =============================================================================

BUILD  ?= build/tb
TEST   ?= smoke_qpsk
SEED   ?= 1
FLIST  ?= rtl/mzd.f
PYTHON ?= python3

VERILATOR_FLAGS = --binary --timing --assert -j 0 -Wno-fatal \
                  -x-assign unique -x-initial unique --top-module tb_top \
                  --timescale 1ns/1ps

TB_SOURCES = dv/tb/mzd_axis_src_bfm.sv \
             dv/tb/mzd_axis_sink_bfm.sv \
             dv/tb/mzd_axil_bfm.sv \
             dv/tb/tb_top.sv

SIM      = $(BUILD)/obj/Vtb_top
CASE_DIR = $(BUILD)/cases/$(TEST)

.PHONY: run build cases accuracy

run: $(SIM) cases
	$(SIM) +verilator+rand+reset+2 +verilator+seed+$(SEED) +TEST=$(TEST) +SEED=$(SEED) \
	    +CASE_DIR=$(CASE_DIR)

build: $(SIM)

$(SIM): $(TB_SOURCES) $(FLIST) $(shell sed -n 's/^\([^-+#].*\.sv\)$$/\1/p' $(FLIST) 2>/dev/null)
	mkdir -p $(BUILD)/obj
	verilator $(VERILATOR_FLAGS) -f $(FLIST) $(TB_SOURCES) -Mdir $(BUILD)/obj -o Vtb_top

cases:
	$(PYTHON) dv/model/mzd_cases.py --case $(TEST) --out $(CASE_DIR)

# accuracy_<mod> tests dump the records that this target scores
accuracy: run
	$(PYTHON) dv/model/mzd_accuracy.py --case $(TEST) --dir $(CASE_DIR)
