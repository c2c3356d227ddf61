# =============================================================================
# coverage.mk : coverage build flags shared by every testbench
# =============================================================================

# COVERAGE=1 instruments the build; COVERAGE_DIR receives the data files
COVERAGE     ?= 0
COVERAGE_DIR ?= $(BUILD)/coverage

ifeq ($(COVERAGE),1)
COVERAGE_FLAGS = --coverage-line --coverage-user dv/coverage/coverage.vlt
coverage_file  = +verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat
else
COVERAGE_FLAGS =
coverage_file  =
endif
