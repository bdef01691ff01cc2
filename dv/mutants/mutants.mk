# one-line RTL faults, each run against its catching test
MUTANT_SELECT ?=
# Mutant builds are compiled at -O0. The rows of unit/e2e run long tests, so -O1 pays
# for itself there, while the few runs on top and match_smoke do not repay its compile.
export MUTANT_CFLAGS_unit_e2e ?= -O1

.PHONY: mutants
mutants:
	BUILD_DIR="$(BUILD_DIR)" MUTANT_LONG_TBS="$(LONG_TBS)" python3 dv/mutants/run.py $(MUTANT_SELECT)
