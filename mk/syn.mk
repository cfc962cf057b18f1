# ASAP7 synthesis and layout through the OpenROAD flow

SYN_DIR := $(BUILD)/syn
SYN_NPROC ?= 2
SYN_REPORTS := $(SYN_DIR)/reports/asap7/cw_rma/base
ORFS := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(abspath $(SYN_DIR)) NUM_CORES=$(SYN_NPROC) TMPDIR=/tmp

.PHONY: flow-home synth-summary pnr-summary

# Require the OpenROAD flow scripts from the environment
flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "[syn] FAIL: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }

synth: flow-home
	@echo "[synth] full-size synthesis of cw_rma for ASAP7"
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

pnr: flow-home
	@echo "[pnr] layout of cw_rma for ASAP7"
	@mkdir -p $(SYN_DIR)
	$(ORFS) finish
	@$(MAKE) --no-print-directory pnr-summary

# Fail on missing reports, negative slack at either check or router DRC violations
pnr-summary:
	@timing=$(SYN_REPORTS)/6_finish.rpt; drc=$(SYN_REPORTS)/5_route_drc.rpt; \
	test -f $$timing || { echo "[pnr] FAIL: no $$timing"; exit 1; }; \
	setup=$$(awk '/^worst slack max / { print $$NF; exit }' $$timing); \
	hold=$$(awk '/^worst slack min / { print $$NF; exit }' $$timing); \
	test -n "$$setup" -a -n "$$hold" || { echo "[pnr] FAIL: no slack in $$timing"; exit 1; }; \
	violations=0; test ! -s $$drc || violations=$$(grep -c 'violation type' $$drc); \
	echo "[pnr] worst setup slack $$setup ps, worst hold slack $$hold ps, DRC violations $$violations"; \
	awk -v s=$$setup -v h=$$hold -v v=$$violations 'BEGIN { exit (s < 0 || h < 0 || v > 0) }'
