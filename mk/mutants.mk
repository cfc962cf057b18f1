# Mutant draw and run

MUTANTS_COUNT ?= 30
MUTANTS_UNITS ?= req

.PHONY: mutants mutants-draw

# Add rows to the table, run only when told the draw's size
mutants-draw:
	bash scripts/mutants.sh $(MUTANTS_COUNT) $(MUTANTS_UNITS)

mutants:
	bash scripts/run_mutants.sh $(MUTANTS_IDS)
