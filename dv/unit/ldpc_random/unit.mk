# =============================================================================
# unit.mk : random packets and throughput of the LDPC decoder
# =============================================================================

BUILD  ?= build/unit/ldpc_random
PYTHON ?= python3
include dv/coverage/coverage.mk
JOBS   ?= $(shell nproc)

TOP_RTL  := $(shell grep -v '^\#' rtl/mzd_ldpc.f)
TB_SRC   := rtl/pkg/mzd_pkg.sv dv/tb/mzd_axis_src_bfm.sv dv/tb/mzd_axis_sink_bfm.sv \
            dv/tb/mzd_axil_bfm.sv dv/unit/ldpc_random/tb_ldpc_random.sv
CASE_GEN := dv/unit/ldpc_random/gen_random_cases.py dv/model/ldpc_model.py

# seeds of the random runs, and the count of packets above Z 32 in the 384 build
SEEDS_32  := 21 22
SEEDS_384 := 23
BIG_384   := 4
PACKETS   := 200
SEED_THRU := 24

# The shared bus models keep their tasks out of line (IMPURE), as in the
# top-level testbench. The ZMAX 384 build is compiled at -O1, which costs
# about a minute more to build and runs about four times faster than -O0.
VFLAGS  := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-IMPURE -x-assign unique \
           -x-initial unique
OPT_32  := -CFLAGS -O0
OPT_384 := -CFLAGS -O1

# Every run goes to its end and leaves a log and an exit status. Assertions
# of the design are counted, not fatal, so one failing case leaves the other
# packets checked, and the verdict below fails on any of them.
RUNS      := $(addprefix run32_,$(SEEDS_32)) $(addprefix run384_,$(SEEDS_384)) throughput
SIM_FLAGS := +verilator+rand+reset+2 +verilator+error+limit+1000

# =============================================================================
# Runs and verdict
# =============================================================================

.PHONY: all run run-32 run-384 run-throughput FORCE
.SECONDARY:
all: run
run: run-32 run-384 run-throughput
	@status=0; \
	for name in $(RUNS); do \
	    log=$(BUILD)/$$name.log; \
	    if [ "$$(cat $$log.status 2>/dev/null)" != 0 ] || ! grep -q '^PASS' $$log \
	        || grep -q '^FAIL\|Assertion failed\|%Error' $$log; then \
	        echo "FAIL ldpc_random $$name"; status=1; \
	    fi; \
	done; \
	[ $$status = 0 ] && echo "PASS ldpc_random: $(RUNS)"; exit $$status

run-32: $(addprefix $(BUILD)/run32_,$(addsuffix .log,$(SEEDS_32)))
run-384: $(addprefix $(BUILD)/run384_,$(addsuffix .log,$(SEEDS_384)))
run-throughput: $(BUILD)/throughput.log
FORCE:

# ZMAX 32: every packet at Z 16 or below
$(BUILD)/run32_%.log: $(BUILD)/z32/Vtb_ldpc_random $(BUILD)/cases32_%/packets.txt FORCE
	$(BUILD)/z32/Vtb_ldpc_random $(SIM_FLAGS) +verilator+seed+$* +CASE_DIR=$(BUILD)/cases32_$* \
	    $(call coverage_file,ldpc_random32_$*) > $@ 2>&1; echo $$? > $@.status; cat $@

$(BUILD)/run384_%.log: $(BUILD)/z384/Vtb_ldpc_random $(BUILD)/cases384_%/packets.txt FORCE
	$(BUILD)/z384/Vtb_ldpc_random $(SIM_FLAGS) +verilator+seed+$* +CASE_DIR=$(BUILD)/cases384_$* \
	    > $@ 2>&1; echo $$? > $@.status; cat $@

$(BUILD)/throughput.log: $(BUILD)/z384/Vtb_ldpc_random $(BUILD)/thru/packets.txt FORCE
	$(BUILD)/z384/Vtb_ldpc_random $(SIM_FLAGS) +verilator+seed+$(SEED_THRU) +CASE_DIR=$(BUILD)/thru \
	    +THROUGHPUT > $@ 2>&1; echo $$? > $@.status; cat $@

# =============================================================================
# Cases and builds
# =============================================================================

$(BUILD)/cases32_%/packets.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_random/gen_random_cases.py --zmax 32 --seed $* --packets $(PACKETS) \
	    --out $(@D)

$(BUILD)/cases384_%/packets.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_random/gen_random_cases.py --zmax 384 --seed $* --packets $(PACKETS) \
	    --big $(BIG_384) --out $(@D)

$(BUILD)/thru/packets.txt: $(CASE_GEN)
	$(PYTHON) dv/unit/ldpc_random/gen_random_cases.py --seed $(SEED_THRU) --throughput --out $(@D)

# register header values, from the same helper as the top-level test
$(BUILD)/ldpc_regs.svh: sw/include/mzd_ldpc_regs.h dv/unit/ldpc_top/ldpc_regs_sv.c
	mkdir -p $(BUILD)
	$(CC) -O1 -Wall -I sw/include dv/unit/ldpc_top/ldpc_regs_sv.c -o $(BUILD)/ldpc_regs_sv
	$(BUILD)/ldpc_regs_sv > $@

$(BUILD)/z%/Vtb_ldpc_random: $(TOP_RTL) $(TB_SRC) $(BUILD)/ldpc_regs.svh
	mkdir -p $(@D)
	verilator $(VFLAGS) $(OPT_$*) +define+LDPC_ZMAX=$* $(if $(filter 32,$*),$(COVERAGE_FLAGS)) \
	    +incdir+$(BUILD) --top-module tb_ldpc_random -Mdir $(@D) -f rtl/mzd_ldpc.f $(TB_SRC) \
	    > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)
