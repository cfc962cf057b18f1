# Mutant draw and run

MUTANTS_COUNT ?= 30
MUTANTS_UNITS ?= req
EQY ?= eqy

.PHONY: mutants mutants-draw

# Add rows to the table, run only when told the draw's size
mutants-draw:
	bash scripts/mutants.sh $(MUTANTS_COUNT) $(MUTANTS_UNITS)

mutants:
	VERILATOR=$(VERILATOR) EQY=$(EQY) bash scripts/run_mutants.sh $(MUTANTS_IDS)
