# =============================================================================
# Makefile : lint, test, coverage, elab and synthesis of Manzini-MIMO
# =============================================================================

BUILD      ?= build
PYTHON     ?= python3
RTL_F      := rtl/mzd.f
TOP        := mzd_top
# the LDPC decoder
LDPC_F     := rtl/mzd_ldpc.f
LDPC_TOP   := mzd_ldpc_top

UNIT_TESTS := $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk))
TOP_TESTS  ?= smoke_qpsk corner_cases worked_example accuracy_qpsk accuracy_16qam accuracy_64qam \
              multi_cell isolation_stall isolation_overrun flush_reenable reconfig \
              reset_midtraffic throughput_64qam throughput_one_cell_tile32 fairness \
              fairness_rate_window start_latency start_latency_small_tiles \
              weight_change isolation_format isolation_pivot order_256qam flush_credit_hold cover_points \
              prep_bound_cell llr_saturated flush_drain accuracy_16qam_seed2120 accuracy_16qam_seed2126 \
              accuracy_64qam_seed2164 fairness_paced_tile32 fairness_paced_tile33 fairness_paced_tile16 \
              fairness_paced_mixed fairness_paced_mixed_prep fairness_paced_startup regs_no_comb_path
EXTRA_TESTS := unit:order/run-printed unit:sched/run-fairness unit:sched/run-fairness-mixed \
               unit:ldpc_top/run-regs corner:1_4_4_1 \
               corner:8_16_32_4 corner:8_16_32_4/throughput_k32
# detector and LDPC decoder together, in dv/system
SYSTEM_TESTS := loop

.PHONY: all lint test coverage elab formal synth pnr gatesim gatesim-ldpc mutants clean ldpc-accuracy-gain1

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# the default build, then the two corner builds that cover every limit
BUILDS     := 8_16_16_2 1_4_4_1 8_16_32_4
# unit wrappers for layout at reduced sizes, read by slang only: Verilator
# -Wall flags the constants of the packages of units a wrapper leaves out
LAYOUT_WRAPPERS := mzd_llr_build mzd_prep_build mzd_order_build mzd_tree_build mzd_tree_stage_build \
                   mzd_chol_rsqrt_build
build_args = -GNumCells=$(word 1,$(subst _, ,$(1))) -GNrMax=$(word 2,$(subst _, ,$(1))) \
             -GKMax=$(word 3,$(subst _, ,$(1))) -GNumEngines=$(word 4,$(subst _, ,$(1)))

# the LDPC decoder at its default lifting size and in its ZMAX 32 build
LDPC_ZMAXES := 32

lint: lint-top $(addprefix lint-build-,$(BUILDS)) $(addprefix lint-wrapper-,$(LAYOUT_WRAPPERS)) \
      lint-ldpc $(addprefix lint-ldpc-,$(LDPC_ZMAXES))

# Each target runs slang after a failed Verilator lint as well, so one run
# reports both.
lint-top:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module $(TOP); status=$$?; \
	slang --quiet -f $(RTL_F) --top $(TOP) && exit $$status

lint-build-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(RTL_F) syn/mzd_build.sv --top-module mzd_build \
	    $(call build_args,$*); status=$$?; \
	slang --quiet -f $(RTL_F) syn/mzd_build.sv --top mzd_build $(subst -G,-G ,$(call build_args,$*)) \
	    && exit $$status

lint-wrapper-%:
	slang --quiet -f $(RTL_F) syn/$*.sv --top $*

lint-ldpc:
	verilator --lint-only -Wall rtl/lint.vlt -f $(LDPC_F) --top-module $(LDPC_TOP); status=$$?; \
	slang --quiet -f $(LDPC_F) --top $(LDPC_TOP) && exit $$status

lint-ldpc-%:
	verilator --lint-only -Wall rtl/lint.vlt -f $(LDPC_F) syn/mzd_ldpc_build.sv --top-module mzd_ldpc_build \
	    -GZMax=$*; status=$$?; \
	slang --quiet -f $(LDPC_F) syn/mzd_ldpc_build.sv --top mzd_ldpc_build -G ZMax=$* && exit $$status

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# COVERAGE=1 builds every test with coverage in a folder of its own
COVERAGE   ?= 0
TEST_BUILD := $(BUILD)$(if $(filter 1,$(COVERAGE)),/cov)

# one compiler cache for the tests and the mutant copies
export MZD_CCACHE_DIR ?= $(abspath $(BUILD))/ccache

test:
	COVERAGE=$(COVERAGE) bash dv/run_tests.sh $(TEST_BUILD) $(addprefix unit:,$(UNIT_TESTS)) \
	    $(addprefix top:,$(TOP_TESTS)) $(EXTRA_TESTS) $(addprefix system:,$(SYSTEM_TESTS))

test-unit-%:
	$(MAKE) -f dv/unit/$*/unit.mk BUILD=$(BUILD)/unit/$*

# the LDPC accuracy points at the natural channel scaling, printed and not
# checked, outside make test
ldpc-accuracy-gain1:
	$(MAKE) -f dv/unit/ldpc_accuracy/unit.mk BUILD=$(BUILD)/unit/ldpc_accuracy gain1

test-top-%:
	$(MAKE) -f dv/tb/tb.mk BUILD=$(BUILD)/tb TEST=$* $(if $(filter accuracy_%,$*),accuracy,run)

test-system-%:
	$(MAKE) -f dv/system/system.mk BUILD=$(BUILD)/system TEST=$* run

# a top-level test in a build corner, such as test-corner-8_16_32_4-throughput_k32
corner_of = $(word 1,$(subst -, ,$(1)))
test-corner-%:
	$(MAKE) -f dv/tb/tb.mk BUILD=$(BUILD)/tb_$(call corner_of,$*) CORNER=$(call corner_of,$*) \
	    TEST=$(word 2,$(subst -, ,$*)) run

# -----------------------------------------------------------------------------
# Coverage of the last make test COVERAGE=1
# -----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/coverage/report.py $(BUILD)/cov/coverage

# -----------------------------------------------------------------------------
# Elaboration and synthesis
# -----------------------------------------------------------------------------
# the detector, the LDPC decoder and its ZMAX 32 build
ELAB_SCRIPTS := elab elab_ldpc elab_ldpc_z32

elab: $(addprefix elab-,$(ELAB_SCRIPTS))

elab-%:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/$*.log -s syn/$*.ys

# -----------------------------------------------------------------------------
# Formal
# -----------------------------------------------------------------------------
FORMAL_TASKS := fifo/prove_d3 fifo/prove_d4 ingress/prove ingress/cover ingress/sender \
                llr/prove llr/cover llr/cover_wrap sched/bmc_e1 sched/bmc_reenable sched/cover_e1 \
                sched_retire/prove sched_retire/cover sched_stream/prove sched_stream/cover sched_stream/cover_ended \
                sched_slots/prove sched_slots/cover sched_links/prove sched_links/cover \
                progress/prove_c2 progress/prove_c3 progress/prove_c2_e2 progress/prove_c3_e2 \
                progress/cover_c3 ldpc_banks/prove ldpc_banks/cover \
                ldpc_core/bmc ldpc_core/bmc_short ldpc_core/bmc_slots ldpc_core/cover \
                ldpc_egress/prove ldpc_egress/cover ldpc_progress/bmc ldpc_progress/reach

formal:
	bash dv/formal/run_formal.sh $(BUILD)/formal $(FORMAL_TASKS)

SYNTH_TOP    ?= mzd_top
# a build corner such as 1_4_4_1 synthesizes mzd_build with those parameters
SYNTH_BUILD  ?=
# top parameters as name value pairs, such as "KMax 4 Level 0" for a wrapper
SYNTH_PARAMS ?=
# 1 maps with the flow's area script, whose ABC step is far shorter
SYNTH_ABC_AREA ?= 0
# parts of the full build to rerun, such as "mzd_tree mzd_top"
SYNTH_PARTS  ?=
build_params  = NumCells $(word 1,$(subst _, ,$(1))) NrMax $(word 2,$(subst _, ,$(1))) \
                KMax $(word 3,$(subst _, ,$(1))) NumEngines $(word 4,$(subst _, ,$(1)))
empty        :=
space        := $(empty) $(empty)
param_suffix  = $(if $(strip $(1)),_$(subst $(space),_,$(strip $(1))))
SYNTH_DIR     = $(BUILD)/synth_$(if $(SYNTH_BUILD),mzd_build_$(SYNTH_BUILD),$(SYNTH_TOP))$(call param_suffix,$(SYNTH_PARAMS))

synth:
	@test -z "$(SYNTH_BUILD)" -o -z "$(SYNTH_PARAMS)" || { echo "SYNTH_BUILD and SYNTH_PARAMS exclude each other"; exit 1; }
	MZD_PARAMS="$(if $(SYNTH_BUILD),$(call build_params,$(SYNTH_BUILD)),$(SYNTH_PARAMS))" MZD_PARTS="$(SYNTH_PARTS)" \
	    ABC_AREA=$(SYNTH_ABC_AREA) bash syn/synth.sh $(SYNTH_DIR) $(if $(SYNTH_BUILD),mzd_build,$(SYNTH_TOP))

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# One unit at a time. Units past about 30,000 cells do not fit the memory of
# the build machine and are left out of the default list. The larger units are
# laid out through their wrappers in syn/ at a reduced size or as one stage,
# with PNR_PARAMS as name value pairs for the one top of PNR_TOP.
PNR_UNITS  ?= mzd_csr mzd_ingress mzd_sched
PNR_TOP    ?=
PNR_PARAMS ?=
PNR_ARGS   ?=
pnr_runs    = $(or $(PNR_TOP),$(PNR_UNITS))
pnr_dir     = $(BUILD)/pnr_$(1)$(call param_suffix,$(PNR_PARAMS))

pnr:
	@test -z "$(PNR_PARAMS)" -o "$(words $(PNR_TOP))" = 1 || { echo "PNR_PARAMS needs one PNR_TOP"; exit 1; }
	status=0; \
	$(foreach unit,$(pnr_runs),MZD_PARAMS="$(PNR_PARAMS)" bash syn/pnr.sh $(call pnr_dir,$(unit)) \
	    $(unit) $(PNR_ARGS) || status=1;) \
	python3 syn/pnr_report.py $(foreach unit,$(pnr_runs),$(call pnr_dir,$(unit)) $(unit)) || status=1; \
	exit $$status

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
GATE_BUILD   ?= 1_4_4_1
GATE_CASE    ?= smoke_qpsk_short
GATE_DIR      = $(BUILD)/gate_$(GATE_BUILD)
GATE_NETLIST  = $(BUILD)/synth_mzd_build_$(GATE_BUILD)/results/asap7/mzd_build/base/1_2_yosys.v
ASAP7_CELLS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

gatesim:
	@test -s $(GATE_NETLIST) || { echo "missing $(GATE_NETLIST), run make synth SYNTH_BUILD=$(GATE_BUILD)"; exit 1; }
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(ASAP7_CELLS))" || { echo "no ASAP7 cell models under FLOW_HOME"; exit 1; }
	mkdir -p $(GATE_DIR)
	rm -f $(GATE_DIR)/tb_gate.vvp
	$(PYTHON) dv/model/mzd_cases.py --case $(GATE_CASE) --out $(GATE_DIR)/cases/$(GATE_CASE)
	iverilog -g2012 -s tb_gate -o $(GATE_DIR)/tb_gate.vvp dv/gate/tb_gate.sv dv/models/*.sv \
	    $(GATE_NETLIST) $(ASAP7_CELLS) 2>&1 | grep -v 'sorry: ifnone with an edge-sensitive path' || true
	test -s $(GATE_DIR)/tb_gate.vvp
	vvp -n $(GATE_DIR)/tb_gate.vvp +CASE_DIR=$(GATE_DIR)/cases/$(GATE_CASE) | tee $(GATE_DIR)/gatesim.log
	grep -q '^PASS' $(GATE_DIR)/gatesim.log

# ZMAX 32 decoder, from make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS="ZMax 32"
LDPC_GATE_DIR     = $(BUILD)/gate_ldpc
LDPC_GATE_NETLIST = $(BUILD)/synth_mzd_ldpc_build_ZMax_32/results/asap7/mzd_ldpc_build/base/1_2_yosys.v

gatesim-ldpc:
	@test -s $(LDPC_GATE_NETLIST) || { echo "missing $(LDPC_GATE_NETLIST), run make synth SYNTH_TOP=mzd_ldpc_build SYNTH_PARAMS=\"ZMax 32\""; exit 1; }
	@test -n "$(filter %SEQ_RVT_TT_220101.v,$(ASAP7_CELLS))" || { echo "no ASAP7 cell models under FLOW_HOME"; exit 1; }
	mkdir -p $(LDPC_GATE_DIR)
	rm -f $(LDPC_GATE_DIR)/tb_ldpc_gate.vvp
	$(CC) -O1 -Wall -I sw/include dv/unit/ldpc_top/ldpc_regs_sv.c -o $(LDPC_GATE_DIR)/ldpc_regs_sv
	$(LDPC_GATE_DIR)/ldpc_regs_sv > $(LDPC_GATE_DIR)/ldpc_regs.svh
	$(PYTHON) dv/unit/ldpc_top/gen_top_cases.py --zmax 32 --short --out $(LDPC_GATE_DIR)/cases
	iverilog -g2012 -s tb_ldpc_gate -I $(LDPC_GATE_DIR) -o $(LDPC_GATE_DIR)/tb_ldpc_gate.vvp \
	    dv/gate/tb_ldpc_gate.sv dv/models/*.sv $(LDPC_GATE_NETLIST) $(ASAP7_CELLS) 2>&1 \
	    | grep -v 'sorry: ifnone with an edge-sensitive path' || true
	test -s $(LDPC_GATE_DIR)/tb_ldpc_gate.vvp
	vvp -n $(LDPC_GATE_DIR)/tb_ldpc_gate.vvp +CASE_DIR=$(LDPC_GATE_DIR)/cases | tee $(LDPC_GATE_DIR)/gatesim.log
	grep -q '^PASS' $(LDPC_GATE_DIR)/gatesim.log

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
