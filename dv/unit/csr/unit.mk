# =============================================================================
# unit.mk : register block testbench
# =============================================================================
BUILD ?= build/unit/csr
SRCS  := rtl/pkg/mzd_pkg.sv rtl/csr/mzd_csr.sv dv/unit/csr/tb_csr.sv

.PHONY: run
run: $(BUILD)/Vtb_csr
	$(BUILD)/Vtb_csr +verilator+rand+reset+2 +verilator+seed+7

$(BUILD)/Vtb_csr: $(SRCS)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -j 0 -Wno-fatal -x-assign unique -x-initial unique \
	  --top-module tb_csr -Mdir $(BUILD) -o Vtb_csr $(SRCS) >$(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)
