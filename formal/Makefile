# Formal proofs, one SymbiYosys file per unit, run from this directory

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

SBY ?= sby
BUILD ?= ../build/formal
SBY_JOBS ?= 2

PROOFS := $(basename $(wildcard *.sby))

.PHONY: all $(PROOFS)

all: $(PROOFS)

# Every task must finish with PASS. sby exits non-zero on FAIL, ERROR and UNKNOWN.
$(PROOFS):
	@mkdir -p $(BUILD)
	rm -rf $(BUILD)/$@_*
	TMPDIR=/tmp $(SBY) -f -j $(SBY_JOBS) --prefix $(abspath $(BUILD))/$@ $@.sby 2>&1 | tee $(BUILD)/$@.log | \
	  grep -E 'summary: (engine|successful|failed|counterexample|  failed|  reached)|DONE'
