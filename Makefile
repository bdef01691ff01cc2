SHELL := /bin/bash

RTL_F ?= rtl/brg.f
TOP ?= $(if $(wildcard rtl/top/brg_top.sv),brg_top)
WAIVERS := rtl/lint_waivers.vlt

BUILD_DIR := build
SIM_DIR := $(BUILD_DIR)/sim
ELAB_DIR := $(BUILD_DIR)/elab

TEST_LIST := dv/tests.txt
KNOWN_FAILING := dv/known_failing.txt
TEST_TIMEOUT ?= 1200
VERILATOR_JOBS ?= 2
MEMORY_LIMIT_BITS := 4096

export TMPDIR := /tmp

HASH := $(shell printf '\043')

.PHONY: lint elab test coverage format FORCE

# lint
# Without a top level, every library module in the file list is linted on its own.
LIB_TOPS := $(basename $(notdir $(filter rtl/lib/%.sv,$(shell cat $(RTL_F) 2>/dev/null))))

lint:
	@status=0; \
	if [ ! -f $(RTL_F) ]; then echo "lint: $(RTL_F) is missing"; exit 1; fi; \
	for top in $(if $(TOP),$(TOP),$(LIB_TOPS)); do \
	  echo "verilator lint: $$top"; \
	  verilator --lint-only -Wall $(WAIVERS) -f $(RTL_F) --top-module $$top || status=1; \
	done; \
	echo "slang: $(if $(TOP),$(TOP),every top level)"; \
	slang -Werror -f $(RTL_F) $(if $(TOP),--top $(TOP)) || status=1; \
	if [ $$status -ne 0 ]; then echo "lint FAILED"; else echo "lint passed"; fi; \
	exit $$status

# elaboration
# The RAM wrappers are read with their arrays, which stay memory cells and keep the
# run short. Arrays over the limit must carry the wrappers' brg_ram_array attribute.
# The frontend ties an undriven variable to x through a $$buf cell, and a partly
# driven one through a module-level connect with x bits, so both are searched for in
# the netlist as read.
ELAB_LOG := $(ELAB_DIR)/elab.log
ELAB_READ := $(ELAB_DIR)/read.rtlil
ELAB_MEMORIES := $(ELAB_DIR)/memories.rtlil
ELAB_SCRIPT := read_slang -D SYNTHESIS --ignore-assertions -f $(RTL_F) $(if $(TOP),--top $(TOP)); \
  hierarchy -check $(if $(TOP),-top $(TOP)); \
  write_rtlil $(ELAB_READ); \
  proc; \
  flatten; \
  check; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  memory_collect; \
  tee -q -o $(ELAB_MEMORIES) dump t:$$mem_v2 a:brg_ram_array %d; \
  stat

elab:
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_LOG) $(ELAB_READ) $(ELAB_MEMORIES)
	@status=0; \
	timeout 900 yosys -q -l $(ELAB_LOG) -p '$(ELAB_SCRIPT)' > /dev/null || { echo "elab: yosys failed"; status=1; }; \
	if [ ! -s $(ELAB_LOG) ]; then \
	  echo "elab: no log"; status=1; \
	else \
	  grep -q 'End of script' $(ELAB_LOG) || { echo "elab: script did not finish"; status=1; }; \
	  grep -q 'Found and reported 0 problems' $(ELAB_LOG) || { echo "elab: check did not report a clean design"; status=1; }; \
	  grep -E '^ERROR|^Warning:|: warning:|[Ll]atch inferred' $(ELAB_LOG) && status=1; \
	fi; \
	if [ ! -s $(ELAB_READ) ]; then \
	  echo "elab: no netlist"; status=1; \
	else \
	  awk -v quote="'" ' \
	    /^  cell / { cell = $$2; name = $$3 } \
	    /^  end/ { cell = "" } \
	    cell == "$$buf" && $$1 == "connect" && $$2 == "\\A" && $$3 ~ ("^[0-9]+" quote "x+$$") { \
	      print "elab: undriven variable behind " name; bad = 1 } \
	    /^  connect / && $$0 ~ ("[0-9]+" quote "[01xz]*x") { print "elab: partly undriven: " $$0; bad = 1 } \
	    END { exit bad }' $(ELAB_READ) || status=1; \
	fi; \
	if [ ! -f $(ELAB_MEMORIES) ]; then \
	  echo "elab: no memory report"; status=1; \
	else \
	  awk -v limit=$(MEMORY_LIMIT_BITS) ' \
	    $$1 == "cell" && $$2 == "$$mem_v2" { name = $$3; size = 0; width = 0 } \
	    $$1 == "parameter" && $$2 == "\\SIZE" { size = $$3 } \
	    $$1 == "parameter" && $$2 == "\\WIDTH" { width = $$3 } \
	    $$1 == "end" && name != "" { \
	      if (size * width > limit) { print "elab: memory " name " has " size * width " bits outside brg_ram_1p/brg_ram_2p"; bad = 1 } \
	      name = "" } \
	    END { exit bad }' $(ELAB_MEMORIES) || status=1; \
	fi; \
	if [ $$status -ne 0 ]; then echo "elab FAILED, see $(ELAB_LOG)"; else echo "elab passed"; fi; \
	exit $$status

# simulation
# A test line is "<tb_dir> <test> <seed>", with tb_dir relative to dv/.
NORMALIZE_LINE := NF { sub(/^dv\//, "", $$1); sub(/\/$$/, "", $$1); $$1 = $$1; if (!seen[$$0]++) print }
TEST_LINES = $(wildcard $(TEST_LIST) $(KNOWN_FAILING))
ALL_RESULTS := $(shell cat $(TEST_LINES) /dev/null | sed -e 's/$(HASH).*//' | \
  awk 'NF == 3 { dir = $$1; sub(/^dv\//, "", dir); sub(/\/$$/, "", dir); \
  print "$(SIM_DIR)/" dir "/" $$2 "." $$3 ".result" }' | sort -u)
# The longest builds and test runs start first, so that short ones fill the last jobs.
# The runs in LONG_TESTS took over 15 s of processor time each, and are listed
# longest first. A name that is not in the test list runs nothing.
LONG_TBS := top unit/e2e unit/match_smoke unit/match
LONG_TESTS := top/msoak_full.1 top/purge_traffic.1 top/msoak_mixed.1 top/msoak_mixed.2 \
  top/msoak_handoff.2 top/msoak_handoff.1 top/soak_mixed.1 top/soak_mixed.2 top/id_churn.1 \
  top/soak_link.2 top/soak_link.1 top/egress_room_edge.1 top/unexp_full.1 \
  unit/host_tx/stream_rate.2 unit/host_tx/stream_rate.1 unit/host_tx/pad_stall.1 \
  top/mask_random.1 top/soak_backpressure.1 top/mask_random.3 unit/e2e/e2e_event_stall.2 \
  unit/e2e/e2e_event_stall.1 top/rx_framing.1 top/credit_vc.1 top/fabric_random.1 \
  top/fabric_random.2 top/timeout_race.1
LONG_RESULTS := $(foreach run,$(LONG_TESTS),$(filter $(SIM_DIR)/$(run).result,$(ALL_RESULTS)))
TEST_RESULTS := $(LONG_RESULTS) $(filter-out $(LONG_RESULTS), \
  $(foreach tb,$(LONG_TBS),$(filter $(SIM_DIR)/$(tb)/%,$(ALL_RESULTS))) \
  $(filter-out $(foreach tb,$(LONG_TBS),$(SIM_DIR)/$(tb)/%),$(ALL_RESULTS)))
# Test builds are instrumented for line, branch and user coverage, so make test also
# collects what make coverage reports. The C++ is compiled at -O0 because most unit
# tests run for well under a second and the compile dominates. The testbenches below
# run long enough that -O1 pays for itself, and their Slow files (construction and
# initial blocks, run once) stay at -O0. The mutant builds take the same levels.
SIM_CFLAGS ?= -O0
export SIM_CFLAGS_top ?= -O1
export SIM_CFLAGS_unit_e2e ?= -O1
export SIM_CFLAGS_unit_match_smoke ?= -O1
VERILATOR_SIM_FLAGS := --binary --timing --assert --x-initial unique \
  --coverage-line --coverage-user dv/coverage.vlt -j $(VERILATOR_JOBS)
SIM_LEVEL = $(or $(SIM_CFLAGS_$(subst /,_,$(1))),$(SIM_CFLAGS))

# The compiler output is cached in the build folder, so that Verilator's run-time
# library is compiled once for each set of flags and not once per testbench. A
# CCACHE_DIR given from outside is kept, so that a cache can outlive the clone.
export OBJCACHE := $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache

# A testbench is rebuilt only when a file Verilator read for it has changed, as listed
# in its dependency file after the previous build.
-include $(shell find $(SIM_DIR) -name deps.mk 2>/dev/null)

# build status is "ok" or "failed", and a failed build is dated back so that it is retried
$(SIM_DIR)/%/build.status: dv/%/tb.f dv/%/top.txt dv/coverage.vlt Makefile
	@mkdir -p $(@D)
	@top=$$(cat dv/$*/top.txt 2>/dev/null | awk 'NF { print $$1; exit }'); \
	rm -f $(@D)/sim.bin $(@D)/deps.mk; \
	echo "building dv/$* ($$top)"; \
	echo "dv/$* needs tb.f and top.txt" > $(@D)/build.log; \
	TIMEFORMAT="%U %S"; \
	if [ -n "$$top" ] && [ -f dv/$*/tb.f ] && \
	   { time verilator $(VERILATOR_SIM_FLAGS) -MAKEFLAGS OPT_FAST=$(call SIM_LEVEL,$*) \
	     -MAKEFLAGS OPT_GLOBAL=$(call SIM_LEVEL,$*) -MAKEFLAGS OPT_SLOW=-O0 \
	     -f dv/$*/tb.f --top-module $$top \
	     -Mdir $(@D) -o sim.bin > $(@D)/build.log 2>&1; } 2> $(@D)/build.time; then \
	  echo ok > $@; \
	  awk -v dir=dv/$* '{ printf "built %s with %.0f s of processor time\n", dir, $$1 + $$2 }' \
	    $(@D)/build.time; \
	  tr ' ' '\n' < $(@D)/V$${top}__ver.d | grep -E '^(rtl|dv)/' | sort -u | \
	    awk -v target=$@ '{ print target ": " $$0; print $$0 ":" }' > $(@D)/deps.mk; \
	else \
	  echo "build of dv/$* failed, see $(@D)/build.log"; \
	  echo failed > $@; touch -d @0 $@; \
	fi

.PRECIOUS: $(SIM_DIR)/%/build.status

.SECONDEXPANSION:
$(SIM_DIR)/%.result: $$(dir $$@)build.status FORCE
	@dir=$(@D); name=$(notdir $*); test=$${name%.*}; seed=$${name##*.}; \
	log=$(SIM_DIR)/$*.log; \
	rm -f $$log $@; \
	if [ "$$(cat $$dir/build.status)" != ok ] || [ ! -x $$dir/sim.bin ]; then \
	  echo "FAIL build failed" > $@; exit 0; \
	fi; \
	rm -f $(SIM_DIR)/$*.dat; \
	timeout $(TEST_TIMEOUT) $$dir/sim.bin +test=$$test +seed=$$seed \
	  +verilator+rand+reset+2 +verilator+seed+$$seed \
	  +verilator+coverage+file+$(SIM_DIR)/$*.dat > $$log 2>&1; \
	rc=$$?; \
	if [ $$rc -eq 124 ]; then verdict="FAIL time-out"; \
	elif [ ! -s $$log ]; then verdict="FAIL no log"; \
	elif [ $$rc -ne 0 ]; then verdict="FAIL exit code $$rc"; \
	elif grep -qE '^(%Error|%Fatal|FAIL)' $$log; then verdict="FAIL error in log"; \
	elif ! grep -qx 'TEST PASSED' $$log; then verdict="FAIL no TEST PASSED line"; \
	else verdict=PASS; fi; \
	echo "$$verdict" > $@

FORCE:

test: $(TEST_RESULTS)
	@if [ ! -f $(TEST_LIST) ]; then echo "test: $(TEST_LIST) is missing"; exit 1; fi; \
	known=$$(cat $(wildcard $(KNOWN_FAILING)) /dev/null | sed -e 's/$(HASH).*//' | awk '$(NORMALIZE_LINE)'); \
	passed=0; failed=0; known_failed=0; \
	while read -r dir test seed extra; do \
	  line="$$dir $$test $$seed"; \
	  if [ -z "$$seed" ] || [ -n "$$extra" ]; then \
	    echo "FAIL        malformed line: $$dir $$test $$seed $$extra"; failed=$$((failed + 1)); continue; \
	  fi; \
	  result=$$(cat $(SIM_DIR)/$$dir/$$test.$$seed.result 2>/dev/null || echo "FAIL no result"); \
	  if [ "$$result" = PASS ]; then \
	    if grep -qxF "$$line" <<< "$$known"; then echo "PASS        $$line (listed as known failing)"; \
	    else echo "PASS        $$line"; fi; \
	    passed=$$((passed + 1)); \
	  elif grep -qxF "$$line" <<< "$$known"; then \
	    echo "KNOWN FAIL  $$line: $${result#FAIL }"; failed=$$((failed + 1)); known_failed=$$((known_failed + 1)); \
	  else \
	    echo "FAIL        $$line: $${result#FAIL }, log $(SIM_DIR)/$$dir/$$test.$$seed.log"; failed=$$((failed + 1)); \
	  fi; \
	done < <(cat $(TEST_LIST) $(wildcard $(KNOWN_FAILING)) | sed -e 's/$(HASH).*//' | awk '$(NORMALIZE_LINE)'); \
	if [ $$((passed + failed)) -eq 0 ]; then echo "test: no tests listed"; exit 1; fi; \
	echo "$$known_failed known failing, listed in $(KNOWN_FAILING) and not counted below"; \
	echo "$$passed passed, $$((failed - known_failed)) failed"; \
	[ $$((failed - known_failed)) -eq 0 ]

# coverage
# Read from the coverage data that every test of make test writes.
COVERAGE_DIR := $(BUILD_DIR)/coverage

coverage: test
	@mkdir -p $(COVERAGE_DIR)
	@python3 dv/coverage.py $(SIM_DIR) $(TEST_LIST) $(wildcard $(KNOWN_FAILING)) > $(COVERAGE_DIR)/report.txt; \
	status=$$?; \
	grep -E '^coverage' $(COVERAGE_DIR)/report.txt || { echo "coverage: no figures, see $(COVERAGE_DIR)/report.txt"; status=1; }; \
	if [ $$status -ne 0 ]; then echo "coverage FAILED, see $(COVERAGE_DIR)/report.txt"; else echo "coverage passed"; fi; \
	exit $$status

include model/model.mk
include dv/mutants/mutants.mk
include syn/syn.mk
include formal/formal.mk

format:
	verible-verilog-format --inplace $$(find rtl dv -type f \( -name '*.sv' -o -name '*.svh' \))
