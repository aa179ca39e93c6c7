# Mutation runs

# Units whose share of the mutant table runs, added as each unit's own tests pass
MUTANT_UNITS ?=
MUTANT_TABLE ?= dv/mutants/mutants.csv

.PHONY: mutants

mutants:
	@if [ -z "$(strip $(MUTANT_UNITS))" ]; then echo "mutants: MUTANT_UNITS is empty"; exit 1; fi
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) --units $(MUTANT_UNITS)
