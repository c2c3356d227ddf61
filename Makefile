# =============================================================================
# Makefile : lint, test, coverage, elab and synthesis of Manzini-MIMO
# =============================================================================

BUILD      ?= build
PYTHON     ?= python3
RTL_F      := rtl/mzd.f
TOP        := mzd_top

UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))
TOP_TESTS  ?= smoke_qpsk corner_cases worked_example accuracy_qpsk accuracy_16qam accuracy_64qam \
              multi_cell isolation_stall isolation_overrun flush_reenable reconfig \
              reset_midtraffic throughput_64qam fairness start_latency weight_change cover_points
EXTRA_TESTS := unit:order/run-printed corner:1_4_4_1 corner:8_16_32_4

.PHONY: all lint test coverage elab synth mutants model clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# the default build, then the two corner builds that cover every limit
BUILDS     := 8_16_16_2 1_4_4_1 8_16_32_4
build_args = -GNumCells=$(word 1,$(subst _, ,$(1))) -GNrMax=$(word 2,$(subst _, ,$(1))) \
             -GKMax=$(word 3,$(subst _, ,$(1))) -GNumEngines=$(word 4,$(subst _, ,$(1)))

lint:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP)
	slang --quiet -f $(RTL_F) --top $(TOP)
	$(foreach b,$(BUILDS),verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) syn/mzd_build.sv \
	    --top-module mzd_build $(call build_args,$(b)) &&) true
	$(foreach b,$(BUILDS),slang --quiet -f $(RTL_F) syn/mzd_build.sv --top mzd_build \
	    $(subst -G,-G ,$(call build_args,$(b))) &&) true

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# COVERAGE=1 builds every test with coverage in a folder of its own
COVERAGE   ?= 0
TEST_BUILD := $(BUILD)$(if $(filter 1,$(COVERAGE)),/cov)

test:
	COVERAGE=$(COVERAGE) bash dv/run_tests.sh $(TEST_BUILD) $(addprefix unit:,$(UNIT_TESTS)) \
	    $(addprefix top:,$(TOP_TESTS)) $(EXTRA_TESTS)

test-unit-%:
	$(MAKE) -f dv/unit/$*/unit.mk BUILD=$(BUILD)/unit/$*

test-top-%:
	$(MAKE) -f dv/tb/tb.mk BUILD=$(BUILD)/tb TEST=$* $(if $(filter accuracy_%,$*),accuracy,run)

# -----------------------------------------------------------------------------
# Coverage of the last make test COVERAGE=1
# -----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/coverage/report.py $(BUILD)/cov/coverage

# -----------------------------------------------------------------------------
# Elaboration and synthesis
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

SYNTH_TOP ?= mzd_top

synth:
	bash syn/synth.sh $(BUILD)/synth_$(SYNTH_TOP) $(SYNTH_TOP)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
