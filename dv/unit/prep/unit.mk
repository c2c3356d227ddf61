# =============================================================================
# unit.mk : prep testbench
# =============================================================================
BUILD ?= build/unit/prep
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)
SRCS  := rtl/pkg/mzd_pkg.sv rtl/common/mzd_fifo.sv rtl/prep/mzd_prep_pkg.sv \
         rtl/prep/mzd_prep_seed_rom.sv rtl/prep/mzd_prep_prog_rom.sv \
         rtl/prep/mzd_prep_mul.sv rtl/prep/mzd_prep_recip.sv rtl/prep/mzd_prep_gram.sv \
         rtl/prep/mzd_prep_solve.sv rtl/prep/mzd_prep.sv dv/unit/prep/tb_prep.sv

.PHONY: run
run: $(BUILD)/Vtb_prep $(BUILD)/prep_vectors.txt
	$(BUILD)/Vtb_prep +verilator+rand+reset+2 +verilator+seed+5 +vectors=$(BUILD)/prep_vectors.txt \
	  $(call coverage_file,prep)

$(BUILD)/prep_vectors.txt: dv/unit/prep/gen_prep_vectors.py
	mkdir -p $(BUILD)
	python3 dv/unit/prep/gen_prep_vectors.py $@

$(BUILD)/Vtb_prep: $(SRCS)
	mkdir -p $(BUILD)
	verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -x-assign unique -x-initial unique \
	  -CFLAGS -O0 $(COVERAGE_FLAGS) --top-module tb_prep -Mdir $(BUILD) -o Vtb_prep $(SRCS) >$(BUILD)/build.log 2>&1 \
	  || (cat $(BUILD)/build.log; exit 1)
