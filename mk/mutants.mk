# Mutant draw and run

MUTANTS_COUNT ?= 30
MUTANTS_UNITS ?= req
EQY ?= eqy

.PHONY: mutants mutants-draw mutants-control

# Add rows to the table, run only when told the draw's size
mutants-draw:
	bash scripts/mutants.sh $(MUTANTS_COUNT) $(MUTANTS_UNITS)

mutants:
	VERILATOR=$(VERILATOR) EQY=$(EQY) bash scripts/run_mutants.sh $(MUTANTS_IDS)

# Run proof scripts on the faults of killed rows, each must be refuted
MUTANTS_CONTROLS ?= 23:dv/mutants/eqy/21.eqy 35:dv/mutants/eqy/36.eqy 6:dv/mutants/eqy/11.eqy

mutants-control:
	bash scripts/run_mutants.sh --control $(MUTANTS_CONTROLS)
