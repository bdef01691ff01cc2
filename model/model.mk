# Murphi models, run by make model (outside CI). Each model file holds two
# parts that are checked separately, selected with the C preprocessor.
BUILD_DIR ?= build
MODEL_DIR := $(BUILD_DIR)/model
MODEL_RUNS := link order table timeout tracker class
RUMUR ?= rumur
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -mcx16 -std=gnu11
MODEL_TIMEOUT ?= 300
MODEL_CPP := cpp -x c -P -undef -nostdinc

# the order model ends in quiet states once its packets are used up; its
# liveness property checks progress instead
RUMUR_FLAGS_link := --threads 2
RUMUR_FLAGS_order := --threads 2 --deadlock-detection off
RUMUR_FLAGS_table := --threads 2 --pack-state off
RUMUR_FLAGS_timeout := --threads 2 --pack-state off
RUMUR_FLAGS_tracker := --threads 2 --pack-state off
RUMUR_FLAGS_class := --threads 2 --pack-state off

.PHONY: model

$(MODEL_DIR)/link.m: model/link_ordering.m
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CPP) -DLINK $< > $@

$(MODEL_DIR)/order.m: model/link_ordering.m
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CPP) -DORDER $< > $@

$(MODEL_DIR)/table.m: model/free_pipeline.m
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CPP) -DTABLE $< > $@

$(MODEL_DIR)/timeout.m: model/free_pipeline.m
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CPP) -DTABLE -DTIMEOUT $< > $@

$(MODEL_DIR)/tracker.m: model/free_pipeline.m
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CPP) -DTRACKER $< > $@

$(MODEL_DIR)/class.m: model/free_pipeline.m
	@mkdir -p $(MODEL_DIR)
	$(MODEL_CPP) -DCLASS $< > $@

$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(RUMUR) $(RUMUR_FLAGS_$*) --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# a model passes only if it explores every state and reports no error
model: $(addprefix $(MODEL_DIR)/,$(addsuffix .bin,$(MODEL_RUNS)))
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$run.bin > $(MODEL_DIR)/$$run.log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q 'No error found' $(MODEL_DIR)/$$run.log; then \
	    echo "model $$run: PASS ($$(grep -E 'states, .* rules fired' $(MODEL_DIR)/$$run.log | tail -n 1 | sed -e 's/^[[:space:]]*//'))"; \
	  elif [ $$rc -eq 124 ]; then \
	    echo "model $$run: FAIL (did not finish in $(MODEL_TIMEOUT) s)"; status=1; \
	  else \
	    echo "model $$run: FAIL (exit $$rc, see $(MODEL_DIR)/$$run.log)"; status=1; \
	  fi; \
	done; \
	exit $$status
