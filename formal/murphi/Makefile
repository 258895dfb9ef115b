# Record protocol of the cascade in Murphi, checked by rumur, run from this directory

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= ../../build/model
RUN := ./run_model.sh $(BUILD)

# Every fault kind, 8 words lost in a row on a link
ALL_FAULTS :=
# Single lost words on the links, no resets
WORD_DROP := DROP_RUN=1 SOFT_RESET=false HARD_RESET=false LOCAL_DROP=false

# Deliberately weakened copies, one thread each so that the first error found
# is always the same one
WEAK := MODEL_THREADS=1 ./run_model.sh $(BUILD)

PROTOCOL_RUNS := two_chips three_chips two_chips_word_drop three_chips_word_drop
WEAK_RUNS := no_burst_rule no_burst_rule_divergence no_rejoin_trip trip_keeps_count \
             short_apply_lead short_merge_timeout short_merge_timeout_divergence short_hold_timeout

.PHONY: all check-tool $(PROTOCOL_RUNS) $(WEAK_RUNS)

all: $(PROTOCOL_RUNS) $(WEAK_RUNS)

check-tool:
	@command -v rumur > /dev/null || \
	  { echo "model: rumur is not on PATH, it comes with the Debian package rumur" >&2; exit 1; }

# The protocol as specified
two_chips: check-tool
	$(RUN) $@ pass CHIPS=2 $(ALL_FAULTS)

three_chips: check-tool
	$(RUN) $@ pass CHIPS=3 $(ALL_FAULTS)

two_chips_word_drop: check-tool
	$(RUN) $@ pass CHIPS=2 $(WORD_DROP)

three_chips_word_drop: check-tool
	$(RUN) $@ pass CHIPS=3 $(WORD_DROP)

# Each rule of the specification taken out again, two chips
no_burst_rule: check-tool
	$(WEAK) $@ "update formed from the numbers of two contribution records" CHIPS=2 BURST_RULE=false

no_burst_rule_divergence: check-tool
	$(WEAK) $@ pass CHIPS=3 BURST_RULE=false CHECK_SOUND=false \
	  SOFT_RESET=false HARD_RESET=false LOCAL_DROP=false

no_rejoin_trip: check-tool
	$(WEAK) $@ "silent divergence: chips disagree and no trip resolves it" CHIPS=2 REJOIN_TRIP=false

trip_keeps_count: check-tool
	$(WEAK) $@ "silent divergence: chips disagree and no trip resolves it" CHIPS=2 TRIP_CLEARS_COUNT=false

short_apply_lead: check-tool
	$(WEAK) $@ "chips disagree without a fault" CHIPS=2 APPLY_LEAD=4

short_merge_timeout: check-tool
	$(WEAK) $@ "merge time-out without a fault" CHIPS=2 MERGE_TIMEOUT=14

short_merge_timeout_divergence: check-tool
	$(WEAK) $@ "silent divergence: chips disagree and no trip resolves it" CHIPS=2 MERGE_TIMEOUT=14 \
	  FAULT_FREE_CHECKS=false

short_hold_timeout: check-tool
	$(WEAK) $@ "held pass timed out without a fault" CHIPS=2 HOLD_TIMEOUT=16
