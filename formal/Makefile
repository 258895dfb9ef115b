# Formal proofs, one SymbiYosys file per unit, run from this directory

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

SBY ?= sby
VERILATOR ?= verilator
BUILD ?= ../build/formal
SBY_JOBS ?= 2

PROOFS := $(basename $(wildcard *.sby))
STIMULI := $(addsuffix _sim.sv,$(PROOFS))

# Tasks of a proof, and those that fail for a known reason
KNOWN := known_fail.txt
sby_tasks = $(shell awk '/^\[tasks\]/ { keep = 1; next } /^\[/ { keep = 0 } keep && NF { print $$1 }' $(1).sby)
known_tasks = $(shell sed -e 's/\#.*//' $(KNOWN) | awk '$$1 == "$(1)" { print $$2 }')

# Sources of every harness, as the .sby files list them, packages first
SIM_SOURCES := $(shell awk '/^\[files\]/ { keep = 1; next } /^\[/ { keep = 0 } keep && NF && !seen[$$0]++' \
                 $(addsuffix .sby,$(PROOFS)))

.PHONY: all sim $(PROOFS)

all: $(PROOFS) sim

# Every task must finish with PASS. sby exits non-zero on FAIL, ERROR and UNKNOWN.
# A task listed in known_fail.txt runs after the others and may end in FAIL
# without failing make, but an ERROR or UNKNOWN there still fails it.
$(PROOFS):
	@mkdir -p $(BUILD)
	rm -rf $(BUILD)/$@_*
	TMPDIR=/tmp $(SBY) -f -j $(SBY_JOBS) --prefix $(abspath $(BUILD))/$@ $@.sby \
	  $(filter-out $(call known_tasks,$@),$(call sby_tasks,$@)) 2>&1 | tee $(BUILD)/$@.log | \
	  grep -E 'summary: (engine|successful|failed|counterexample|  failed|  reached)|DONE'
	@for task in $(call known_tasks,$@); do \
	  reason=$$(sed -e 's/#.*//' $(KNOWN) | \
	    awk -v p=$@ -v t=$$task '$$1 == p && $$2 == t { $$1 = ""; $$2 = ""; sub(/^ +/, ""); print }'); \
	  TMPDIR=/tmp $(SBY) -f --prefix $(abspath $(BUILD))/$@ $@.sby $$task > $(BUILD)/$@_$$task.log 2>&1 || true; \
	  result=$$(grep -oE 'DONE \([A-Z]+' $(BUILD)/$@_$$task.log | tail -1 | cut -c7-); \
	  grep -E 'summary: (engine|failed|counterexample|  failed)' $(BUILD)/$@_$$task.log || true; \
	  case "$$result" in \
	    PASS) echo "$@ $$task: PASS, note: listed in $(KNOWN) but passed" ;; \
	    FAIL) echo "$@ $$task: FAIL (known failure: $$reason)" ;; \
	    *) echo "$@ $$task: $${result:-no result}"; exit 1 ;; \
	  esac; \
	done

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
