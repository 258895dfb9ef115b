# Formal proofs, one SymbiYosys file per unit, run from this directory

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

SBY ?= sby
VERILATOR ?= verilator
BUILD ?= ../build/formal
SBY_JOBS ?= 2

PROOFS := $(basename $(wildcard *.sby))
SIMS := $(addprefix sim-,$(PROOFS))

# Sources of a harness, as its .sby file lists them
sby_files = $(shell awk '/^\[files\]/ { keep = 1; next } /^\[/ { keep = 0 } keep && NF' $(1).sby)

.PHONY: all sim $(PROOFS) $(SIMS)

all: $(PROOFS) $(SIMS)

sim: $(SIMS)

# Every task must finish with PASS. sby exits non-zero on FAIL, ERROR and UNKNOWN.
$(PROOFS):
	@mkdir -p $(BUILD)
	rm -rf $(BUILD)/$@_*
	TMPDIR=/tmp $(SBY) -f -j $(SBY_JOBS) --prefix $(abspath $(BUILD))/$@ $@.sby 2>&1 | tee $(BUILD)/$@.log | \
	  grep -E 'summary: (engine|successful|failed|counterexample|  failed|  reached)|DONE'

# The SVA copies of the properties, run in Verilator on random stimulus that
# keeps the proof's environment rules. The run fails on any assertion and when
# the stimulus misses an antecedent.
$(SIMS): sim-%:
	@mkdir -p $(BUILD)/sim
	@echo "verilator $*_sim, log in $(BUILD)/sim/$*.build.log"
	@$(VERILATOR) --binary --timing --assert -O2 --build-jobs $(SBY_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module $*_sim -Mdir $(BUILD)/sim/$* -o $*_sim $(call sby_files,$*) $*_sim.sv \
	  > $(BUILD)/sim/$*.build.log 2>&1 || { grep -E '%Error' $(BUILD)/sim/$*.build.log | head -20; exit 1; }
	$(BUILD)/sim/$*/$*_sim 2>&1 | tee $(BUILD)/sim/$*.log | grep -E '_sim:|%Error|%Warning|Assertion'
	@grep -q '_sim: PASS$$' $(BUILD)/sim/$*.log
