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

.PHONY: run run-live
run: $(BUILD)/Vtb_chol $(BUILD)/chol_tests.txt
	$(BUILD)/Vtb_chol +verilator+rand+reset+2 +verilator+seed+11 +build=$(BUILD) \
	  $(call coverage_file,chol)
	$(live_check)

run-live:
	$(live_check)

$(BUILD)/chol_tests.txt: dv/unit/chol/gen_chol.py
	mkdir -p $(BUILD)
	python3 dv/unit/chol/gen_chol.py $(BUILD)

$(BUILD)/Vtb_chol: $(SRCS)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
	  -CFLAGS -O0 $(COVERAGE_FLAGS) --top-module tb_chol -Mdir $(BUILD) -o Vtb_chol $(SRCS) >$(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)

# -----------------------------------------------------------------------------
# Live range check
# -----------------------------------------------------------------------------
# The product must elaborate cleanly. Each case then shortens one live range of
# record_live by one stage in its own copy of rtl/, and slang and Verilator
# must both stop on the message of the stage that reads the dropped entry.
LIVE_SRCS  := $(filter rtl/%,$(SRCS))
LIVE_CASES := output subst column update
LIVE_PKG   := rtl/engine/mzd_chol_pkg.sv

live_edit_output := s/(live.f\[op.row\]\[op.col\], OutCycle)/(live.f[op.row][op.col], OutCycle - Interval)/
live_edit_subst  := s/(live.z\[i\], op.issue + 1)/(live.z[i], op.issue + 1 - Interval)/
live_edit_column := s/(live.r\[q\], column_start(q) + RsqLatency)/(live.r[q], column_start(q) + RsqLatency + Interval)/
live_edit_update := s/(live.z\[q\], op.issue + SclLatency)/(live.z[q], op.issue + SclLatency + Interval)/

live_stage_output := mzd_chol: f\[0\]\[0\] read outside
live_stage_subst  := mzd_chol_subst: row 1 step 0 reads outside
live_stage_column := mzd_chol_column 0: scale 0 reads outside
live_stage_update := mzd_chol_column 1: update 1 reads outside

LIVE_SLANG     = slang --quiet $(LIVE_SRCS) --top mzd_chol
LIVE_VERILATOR = verilator --lint-only -Wall rtl/lint.vlt $(LIVE_SRCS) --top-module mzd_chol

define live_case
	rm -rf $(BUILD)/live/$(1)
	mkdir -p $(BUILD)/live/$(1)
	cp -r rtl $(BUILD)/live/$(1)/
	sed -i '$(live_edit_$(1))' $(BUILD)/live/$(1)/$(LIVE_PKG)
	@changed=$$(diff $(LIVE_PKG) $(BUILD)/live/$(1)/$(LIVE_PKG) | grep -c '^>'); \
	  if [ "$$changed" != 1 ]; then echo "FAIL live $(1): $$changed lines changed, not one"; exit 1; fi
	@cd $(BUILD)/live/$(1) && $(LIVE_SLANG) >slang.log 2>&1; slang_status=$$?; \
	  $(LIVE_VERILATOR) >verilator.log 2>&1; verilator_status=$$?; \
	  for tool in slang verilator; do \
	    if ! grep -q '$(live_stage_$(1))' $$tool.log; then \
	      echo "FAIL live $(1): $$tool did not report '$(live_stage_$(1))'"; exit 1; fi; \
	  done; \
	  if [ $$slang_status = 0 ] || [ $$verilator_status = 0 ]; then \
	    echo "FAIL live $(1): elaboration passed"; exit 1; fi; \
	  echo "live $(1): $$(grep -c '^%Warning-USERERROR' verilator.log) reads or writes out of range"

endef

define live_check
	@$(LIVE_SLANG) || (echo "FAIL live: the product does not elaborate"; exit 1)
	@$(LIVE_VERILATOR) >/dev/null 2>&1 || (echo "FAIL live: the product does not lint"; exit 1)
	$(foreach case,$(LIVE_CASES),$(call live_case,$(case)))
	@echo "PASS live: $(words $(LIVE_CASES)) shortened ranges stop elaboration"
endef
