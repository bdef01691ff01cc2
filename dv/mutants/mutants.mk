# one-line RTL faults, each run against its catching test
MUTANT_SELECT ?=

.PHONY: mutants
mutants:
	MUTANT_LONG_TBS="$(LONG_TBS)" python3 dv/mutants/run.py $(MUTANT_SELECT)
