# =============================================================================
# unit.mk : build and run the mzd_ingress unit test
# =============================================================================

BUILD ?= build/unit/ingress
include dv/coverage/coverage.mk
JOBS  ?= $(shell nproc)

INGRESS_RTL := rtl/pkg/mzd_pkg.sv \
               rtl/common/mzd_fifo.sv \
               rtl/common/mzd_ram_sp.sv \
               rtl/common/mzd_rr_arb.sv \
               rtl/ingress/mzd_ingress_hdr_decode.sv \
               rtl/ingress/mzd_ingress_cell.sv \
               rtl/ingress/mzd_ingress_credit.sv \
               rtl/ingress/mzd_ingress_banks.sv \
               rtl/ingress/mzd_ingress_rdport.sv \
               rtl/ingress/mzd_ingress_header.sv \
               rtl/ingress/mzd_ingress.sv
INGRESS_TB  := dv/unit/ingress/tb_mzd_ingress.sv \
               dv/formal/fifo/mzd_fifo_sva.sv \
               dv/formal/ingress/mzd_ingress_sva.sv
INGRESS_BIN := $(BUILD)/obj/Vtb_mzd_ingress

# IMPURE: the out-of-line step, sample and drive tasks touch testbench state
VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-IMPURE \
                   -x-assign unique -x-initial unique -CFLAGS -O0 $(COVERAGE_FLAGS)

.PHONY: all run
all: run

$(INGRESS_BIN): $(INGRESS_RTL) $(INGRESS_TB)
	mkdir -p $(BUILD)
	verilator $(VERILATOR_FLAGS) --top-module tb_mzd_ingress -Mdir $(BUILD)/obj \
	  $(INGRESS_RTL) $(INGRESS_TB) > $(BUILD)/build.log 2>&1 || (cat $(BUILD)/build.log; exit 1)

run: $(INGRESS_BIN)
	$(INGRESS_BIN) +verilator+rand+reset+2 $(call coverage_file,ingress) > $(BUILD)/run.log 2>&1; \
	  status=$$?; cat $(BUILD)/run.log; exit $$status
