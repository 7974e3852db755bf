# Murphi models of the replay protocol, checked with rumur
SHELL  := /bin/bash
RUMUR  ?= rumur
CC     ?= cc
CFLAGS ?= -O2 -mcx16
BUILD  ?= ../../build/model

MODELS := replay_link replay_pipe replay_pipe_8

# Variants that must still fail, one per counterexample in the protocol model
# document: name, model, constant and its changed value
VARIANTS := \
  link_no_clamp:replay_link:CLAMP_READ:false \
  pipe_no_clamp:replay_pipe:CLAMP_READ:false \
  pipe_stale_read:replay_pipe:RX_READ:0 \
  pipe_short_timeout:replay_pipe:TIMEOUT:8

.PHONY: all model counterexamples clean
.SECONDARY:

all model: $(MODELS:%=$(BUILD)/%.pass)

# The pipeline model runs forever by design, so stuck-state detection is off
$(BUILD)/replay_pipe.c $(BUILD)/replay_pipe_8.c: RUMUR_FLAGS := --deadlock-detection off

# 8-lane pacing, with the timeout above the longer round trip
$(BUILD)/replay_pipe_8.m: replay_pipe.m | $(BUILD)
	sed -e 's/^  FLIT_CYC   : 2;/  FLIT_CYC   : 4;/' \
	    -e 's/^  TIMEOUT    : 10;/  TIMEOUT    : 12;/' $< > $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%.c: $(BUILD)/%.m
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

$(BUILD)/%.pass: $(BUILD)/%
	@echo "model: $*"
	@$< > $(BUILD)/$*.log 2>&1 || { tail -40 $(BUILD)/$*.log; exit 1; }
	@grep -E "No error found|states," $(BUILD)/$*.log
	@touch $@

counterexamples: | $(BUILD)
	@set -e; for v in $(VARIANTS); do \
	  IFS=: read name model const value <<< "$$v"; \
	  flags=""; [ $$model = replay_pipe ] && flags="--deadlock-detection off"; \
	  sed "s/^\(  $$const *: *\)[^;]*;/\1$$value;/" $$model.m > $(BUILD)/$$name.m; \
	  grep -q "^  $$const *: *$$value;" $(BUILD)/$$name.m; \
	  $(RUMUR) $$flags --output $(BUILD)/$$name.c $(BUILD)/$$name.m; \
	  $(CC) $(CFLAGS) -o $(BUILD)/$$name $(BUILD)/$$name.c -lpthread; \
	  if $(BUILD)/$$name > $(BUILD)/$$name.log 2>&1; then \
	    echo "$$name: no counterexample found"; exit 1; fi; \
	  echo "$$name: $$(grep -A2 'error trace for' $(BUILD)/$$name.log | tail -1 | sed 's/^[[:space:]]*//')"; \
	done

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
