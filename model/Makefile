# Murphi protocol models, checked with rumur (Debian package rumur)

SHELL := /bin/bash

RUMUR ?= rumur
MODEL_CC ?= cc
BUILD_DIR ?= ../build/models
TIME_LIMIT ?= 300

MODELS := tbt_arb tbt_spec tbt_arb_live tbt_arb_live_three tbt_spec_live

# Every model ends in a state with a rule still enabled, so only a state
# with no enabled rule at all is a deadlock.
RUMUR_FLAGS := --deadlock-detection stuck
MODEL_CFLAGS := -O2 -mcx16

.PHONY: all clean $(MODELS:%=check-%)

all: $(MODELS:%=check-%)

$(BUILD_DIR):
	mkdir -p $@

$(BUILD_DIR)/%.c: %.m | $(BUILD_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "FAIL: $(RUMUR) not found, install the Debian package rumur"; exit 1; }
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $<

# Three channels with one frame each, the only build that fills all three
# contexts. The two cover points that need a second frame on a channel go.
$(BUILD_DIR)/tbt_arb_live_three.c: tbt_arb_live.m | $(BUILD_DIR)
	@command -v $(RUMUR) > /dev/null || { echo "FAIL: $(RUMUR) not found, install the Debian package rumur"; exit 1; }
	sed -e 's/^  CHANNEL_COUNT: 2;/  CHANNEL_COUNT: 3;/' -e 's/^  FRAME_COUNT: 2;/  FRAME_COUNT: 1;/' \
	  -e '/cover "gap declared early for another channel"/d' \
	  -e "/cover \"winner stored behind its channel's replay\"/d" $< > $(BUILD_DIR)/tbt_arb_live_three.m
	@grep -q '^  CHANNEL_COUNT: 3;' $(BUILD_DIR)/tbt_arb_live_three.m && grep -q '^  FRAME_COUNT: 1;' $(BUILD_DIR)/tbt_arb_live_three.m \
	  || { echo "FAIL: three-channel build of tbt_arb_live.m not made"; exit 1; }
	$(RUMUR) $(RUMUR_FLAGS) --output $@ $(BUILD_DIR)/tbt_arb_live_three.m

$(BUILD_DIR)/%: $(BUILD_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run fails on any error the checker reports (assertion, invariant,
# deadlock, liveness, cover not hit) and when it hits the time limit.
$(MODELS:%=check-%): check-%: $(BUILD_DIR)/%
	@log=$(BUILD_DIR)/$*.log; \
	start=$$(date +%s%N); \
	timeout $(TIME_LIMIT) $< > $$log 2>&1; status=$$?; \
	end=$$(date +%s%N); \
	seconds=$$(( (end - start) / 1000000000 )); \
	states=$$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' $$log | tail -n 1); \
	if [ $$status -eq 124 ]; then \
	  echo "FAIL $*: no result within $(TIME_LIMIT) s, see $$log"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q "No error found" $$log; then \
	  grep -A 2 "error trace for" $$log | tail -n 1; \
	  grep "not hit" $$log || true; \
	  echo "FAIL $*: exit status $$status, see $$log"; exit 1; \
	else \
	  echo "PASS $*: $$states states in $$seconds s"; \
	fi

clean:
	rm -f $(MODELS:%=$(BUILD_DIR)/%.c) $(MODELS:%=$(BUILD_DIR)/%) $(MODELS:%=$(BUILD_DIR)/%.log)
	rm -f $(BUILD_DIR)/tbt_arb_live_three.m
