# =============================================================================
# Makefile : lint, test, elab and synthesis of Manzini-MIMO
# =============================================================================

BUILD      ?= build
PYTHON     ?= python3
RTL_F      := rtl/mzd.f
TOP        := mzd_top

UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))
TOP_TESTS  ?= smoke_qpsk worked_example accuracy_qpsk accuracy_16qam accuracy_64qam
EXTRA_TESTS := unit:order/run-printed

.PHONY: all lint test elab synth mutants model clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP)
	slang --quiet -f $(RTL_F) --top $(TOP)

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	bash dv/run_tests.sh $(BUILD) $(addprefix unit:,$(UNIT_TESTS)) $(addprefix top:,$(TOP_TESTS)) $(EXTRA_TESTS)

test-unit-%:
	$(MAKE) -f dv/unit/$*/unit.mk BUILD=$(BUILD)/unit/$*

test-top-%:
	$(MAKE) -f dv/tb/tb.mk BUILD=$(BUILD)/tb TEST=$*

# -----------------------------------------------------------------------------
# Elaboration and synthesis
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

synth:
	bash syn/synth.sh $(BUILD)/synth

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
