# ASAP7 synthesis and layout through the OpenROAD flow

SYN_DIR := $(BUILD)/syn
SYN_NPROC ?= 2
SYN_DESIGN := $(if $(CW_UNIT),cw_$(CW_UNIT),cw_rma)
SYN_REPORTS := $(SYN_DIR)/reports/asap7/$(SYN_DESIGN)/base
ORFS := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(SYN_DIR)) NUM_CORES=$(SYN_NPROC) TMPDIR=/tmp

.PHONY: flow-home synth-summary pnr-summary pnr-units

# Require the OpenROAD flow scripts from the environment
flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "[syn] FAIL: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }

synth: flow-home
	@echo "[synth] $(if $(filter 1,$(CW_REDUCED)),reduced-size,full-size) synthesis of $(SYN_DESIGN) for ASAP7"
	@mkdir -p $(SYN_DIR)
	$(ORFS) synth-report
	@$(MAKE) --no-print-directory synth-summary

# Print cell count and worst setup slack, failing when either is missing
synth-summary:
	@stat=$(SYN_REPORTS)/synth_stat.txt; timing=$(SYN_REPORTS)/1_Post_synthesis.rpt; \
	test -f $$stat || { echo "[synth] FAIL: no $$stat"; exit 1; }; \
	test -f $$timing || { echo "[synth] FAIL: no $$timing"; exit 1; }; \
	cells=$$(awk '$$3 == "cells" { print $$1 }' $$stat | tail -1); \
	slack=$$(awk '/^worst slack max / { print $$NF; exit }' $$timing); \
	test -n "$$cells" || { echo "[synth] FAIL: no cell count in $$stat"; exit 1; }; \
	test -n "$$slack" || { echo "[synth] FAIL: no worst slack in $$timing"; exit 1; }; \
	echo "[synth] cells $$cells, worst setup slack $$slack ps"

# Lay out unit by unit, smallest first, because the whole design is past 40,000 cells
PNR_DIR := $(BUILD)/pnr
PNR_NPROC ?= 2
PNR_UNITS := cmdq db rcv axm ntf reg net tlb gtrk req cmp rsp
PNR_SELECTED := $(if $(CW_UNIT),$(CW_UNIT),$(PNR_UNITS))

pnr: flow-home
	@echo "[pnr] layout of $(addprefix cw_,$(PNR_SELECTED)) for ASAP7"
	@$(MAKE) --no-print-directory pnr-units
	@$(MAKE) --no-print-directory pnr-summary

# Give make -j2 to run two units at once
pnr-units: $(addprefix pnr-unit-,$(PNR_SELECTED))

pnr-unit-%: flow-home
	NUM_CORES=$(PNR_NPROC) syn/pnr_unit.sh $* $(PNR_DIR)/$*

# Fail on a missing figure, negative slack at either corner, open nets or router DRC violations
pnr-summary:
	@syn/pnr_summary.sh $(PNR_DIR) $(PNR_SELECTED)

# Gate-level checks of the synthesized full design
GLS_DIR := $(BUILD)/gls
GLS_NETLIST ?= $(SYN_DIR)/results/asap7/cw_rma/base/1_2_yosys.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
# Compile the flat netlist model file by file without optimization, because gcc
# spends far longer optimizing its large functions than the test takes to run
GLS_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -j 2 \
	--output-groups 0 --top-module cw_tb_top --timescale 1ns/1ps \
	-Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN \
	--output-split 20000 --output-split-cfuncs 20000 \
	-Irtl/include -Idv/tb -Idv/tests -CFLAGS -I$(abspath include) -CFLAGS -O0 \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

.PHONY: gls gls-reset gls-test

gls: gls-reset gls-test

# Check the handshake outputs after reset in Icarus, from unknown flops
gls-reset: flow-home
	@test -f $(GLS_NETLIST) || { echo "[gls] FAIL: no netlist $(GLS_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "[gls] compiling the netlist with the ASAP7 cell models"
	@iverilog -g2005 -o $(GLS_DIR)/reset.vvp -s gls_tb syn/gls_tb.v $(GLS_NETLIST) \
	  syn/models/*.v $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v \
	  > $(GLS_DIR)/iverilog.log 2>&1 || { tail -20 $(GLS_DIR)/iverilog.log; exit 1; }
	@echo "[gls] checking that the testbench sees unknowns without reset"
	@vvp -n $(GLS_DIR)/reset.vvp +reset_cycles=0 > $(GLS_DIR)/no_reset.log 2>&1; \
	  grep -q '^\[gls\] FAIL: .* unknown control values' $(GLS_DIR)/no_reset.log || \
	  { echo "[gls] FAIL: no unknown outputs were seen without reset"; exit 1; }
	@vvp -n $(GLS_DIR)/reset.vvp +reset_cycles=16 | tee $(GLS_DIR)/reset.log
	@grep -q '^\[gls\] PASS' $(GLS_DIR)/reset.log

# Flatten the netlist and build the two-node testbench around it, once for every test run
# on it. The unit checkers bind to modules that flattening removes, so they are left out.
GLS_BIN := $(GLS_DIR)/obj/Vcw_tb_top
GLS_TB_DEPS := $(TB_SOURCES) dv/tb/cw_tb_regs.c dv/tb/cw_tb_util.svh $(wildcard dv/tests/*.svh) \
	include/cw_rma_regs.h

$(GLS_DIR)/cw_rma_flat.v: $(GLS_NETLIST) syn/gls_flatten.tcl $(wildcard syn/models/*.v)
	@mkdir -p $(GLS_DIR)
	@echo "[gls] flattening the netlist with the cell functions from Liberty"
	@TMPDIR=/tmp GLS_NETLIST=$(GLS_NETLIST) GLS_FLAT=$@.tmp \
	  $(YOSYS) -q -l $(GLS_DIR)/flatten.log -c syn/gls_flatten.tcl
	@mv $@.tmp $@

$(GLS_BIN): $(GLS_DIR)/cw_rma_flat.v $(GLS_TB_DEPS)
	@echo "[gls] building the testbench around the netlist"
	@$(VERILATOR) $(GLS_VFLAGS) --Mdir $(GLS_DIR)/obj -o Vcw_tb_top $(GLS_DIR)/cw_rma_flat.v \
	  $(TB_SOURCES) dv/tb/cw_tb_regs.c > $(GLS_DIR)/build.log 2>&1 || \
	  { tail -40 $(GLS_DIR)/build.log; exit 1; }

# Run the tests of the list, or only GLS_TEST with GLS_SEED when it is given
GLS_LIST ?= dv/tests/cases/gls.txt
GLS_TEST ?=
GLS_SEED ?= 1

gls-test: flow-home
	@test -f $(GLS_NETLIST) || { echo "[gls] FAIL: no netlist $(GLS_NETLIST), run make synth"; exit 1; }
	@$(MAKE) --no-print-directory $(GLS_BIN)
	@if [ -n "$(GLS_TEST)" ]; then echo "$(GLS_TEST) $(GLS_SEED)"; else cat $(GLS_LIST); fi \
	  > $(GLS_DIR)/tests.txt
	@syn/gls_tests.sh $(GLS_BIN) $(GLS_DIR)/logs $(GLS_DIR)/tests.txt
