# Formal proofs, one SymbiYosys file per unit, run from this directory

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

SBY ?= sby
VERILATOR ?= verilator
BUILD ?= ../build/formal
SBY_JOBS ?= 2

PROOFS := $(basename $(wildcard *.sby))
STIMULI := $(addsuffix _sim.sv,$(PROOFS))

# Sources of every harness, as the .sby files list them, packages first
SIM_SOURCES := $(shell awk '/^\[files\]/ { keep = 1; next } /^\[/ { keep = 0 } keep && NF && !seen[$$0]++' \
                 $(addsuffix .sby,$(PROOFS)))

.PHONY: all sim $(PROOFS)

all: $(PROOFS) sim

# Every task must finish with PASS. sby exits non-zero on FAIL, ERROR and UNKNOWN.
$(PROOFS):
	@mkdir -p $(BUILD)
	rm -rf $(BUILD)/$@_*
	TMPDIR=/tmp $(SBY) -f -j $(SBY_JOBS) --prefix $(abspath $(BUILD))/$@ $@.sby 2>&1 | tee $(BUILD)/$@.log | \
	  grep -E 'summary: (engine|successful|failed|counterexample|  failed|  reached)|DONE'

# The SVA copies of the properties, run in Verilator on random stimulus that
# keeps each proof's environment rules, all harnesses in one build. The run
# fails on any assertion and when a stimulus misses an antecedent.
sim:
	@mkdir -p $(BUILD)/sim
	@echo "verilator ndb_formal_sim, log in $(BUILD)/sim/build.log"
	@$(VERILATOR) --binary --timing --assert -O2 --build-jobs $(SBY_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module ndb_formal_sim -Mdir $(BUILD)/sim/obj -o ndb_formal_sim \
	  $(SIM_SOURCES) $(STIMULI) ndb_formal_sim.sv \
	  > $(BUILD)/sim/build.log 2>&1 || { grep -E '%Error' $(BUILD)/sim/build.log | head -20; exit 1; }
	$(BUILD)/sim/obj/ndb_formal_sim 2>&1 | tee $(BUILD)/sim/run.log | grep -E '_sim:|%Error|%Warning|Assertion'
	@test $$(grep -c '_sim: PASS$$' $(BUILD)/sim/run.log) -eq $$(( $(words $(PROOFS)) + 1 ))
