# Conwy-RMA build, lint and test targets

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/cw_rma.f

.PHONY: all ci lint test elab model mutants synth pnr clean
all: lint elab test

# Checks run on every change
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) test
	$(MAKE) mutants

include $(wildcard mk/*.mk)

clean:
	rm -rf $(BUILD)
