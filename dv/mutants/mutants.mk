# one-line RTL faults, each run against its catching test
MUTANT_SELECT ?=

.PHONY: mutants
mutants:
	dv/mutants/run.sh $(MUTANT_SELECT)
