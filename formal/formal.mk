# SymbiYosys proofs, one folder per proof under formal/, run by CI. Each runs
# from its own folder, whose sby file takes the RTL folder from there. A proof
# passes only when sby reports PASS within the time limit; a missing proof, a
# counterexample, an error or a time-out fails the target.
FORMAL_DIR := $(or $(BUILD_DIR),build)/formal
# longest first, so that make -j ends with the short ones
FORMAL_PROOFS := match ingress credit ingress_induction eject order
FORMAL_TIMEOUT ?= 600
FORMAL_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
# proofs too long for CI, run by make formal_long
FORMAL_LONG_PROOFS := match_walk ingress_induction_large
FORMAL_LONG_TIMEOUT ?= 1800
FORMAL_LONG_RESULTS := $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_LONG_PROOFS)))

.PHONY: formal formal_long

# a result is one line: proof, engine, depth or "unbounded", verdict, seconds
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@sby_file=formal/$*/$*.sby; \
	if [ ! -f $$sby_file ]; then \
	  printf '%-23s %-16s %-10s %-8s %s\n' $* - - MISSING 0 > $@; exit 0; \
	fi; \
	engine=$$(awk '/^\[engines\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { $$1 = $$1; gsub(/ /, "-"); print; exit }' $$sby_file); \
	mode=$$(awk '$$1 == "mode" { print $$2; exit }' $$sby_file); \
	depth=$$(awk '$$1 == "depth" { print $$2; exit }' $$sby_file); \
	if [ "$$mode" = prove ]; then depth=unbounded; fi; \
	rm -rf $(FORMAL_DIR)/$*; \
	start=$$(date +%s); \
	(cd formal/$* && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f $*.sby -d $(abspath $(FORMAL_DIR))/$*) \
	  > $(FORMAL_DIR)/$*.log 2>&1; \
	rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk 'NR == 1 { print $$1 }' $(FORMAL_DIR)/$*/status 2>/dev/null); \
	if [ $$rc -eq 124 ]; then verdict=TIMEOUT; \
	elif [ "$$status" = PASS ] && [ $$rc -eq 0 ]; then verdict=PASS; \
	elif [ -n "$$status" ]; then verdict=$$status; \
	else verdict=ERROR; fi; \
	printf '%-23s %-16s %-10s %-8s %s\n' $* "$${engine:--}" "$${depth:--}" $$verdict $$seconds > $@

formal: PROOFS := $(FORMAL_PROOFS)
formal: $(FORMAL_RESULTS)
formal_long: PROOFS := $(FORMAL_LONG_PROOFS)
formal_long: FORMAL_TIMEOUT = $(FORMAL_LONG_TIMEOUT)
formal_long: $(FORMAL_LONG_RESULTS)

formal formal_long:
	@status=0; \
	for proof in $(PROOFS); do \
	  line=$$(cat $(FORMAL_DIR)/$$proof.result 2>/dev/null); \
	  if [ $$(wc -l < $(FORMAL_DIR)/$$proof.result 2>/dev/null || echo 0) -ne 1 ]; then \
	    echo "$$proof: no result"; status=1; continue; \
	  fi; \
	  echo "$$line"; \
	  [ "$$(awk '{ print $$4 }' <<< "$$line")" = PASS ] || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "$@ FAILED, logs in $(FORMAL_DIR)"; else echo "$@ passed"; fi; \
	exit $$status

# the unit testbenches that bind the concurrent properties rebuild when they change
FORMAL_SVA_TBS := $(shell grep -l '^formal/sva/' dv/unit/*/tb.f 2>/dev/null)
$(patsubst dv/%/tb.f,$(SIM_DIR)/%/build.status,$(FORMAL_SVA_TBS)): $(wildcard formal/sva/*.sv)
