# Narmada-DBF checks and builds, run from the repository root

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP ?= ndb_top
BUILD := build
JOBS ?= $(shell nproc)

RTL_FILES := rtl/ndb.f
SIM_FILES := rtl/ndb_sim.f
LINT_WAIVERS := rtl/lint_waivers.vlt

# Reduced build for layout, beside the full size given by the defaults
REDUCED_PARAMS := NumElem=4 NumBeam=1

# Liberty views of the memory macros, read as black boxes
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
MACRO_LIBS := $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib
MACRO_LIBS += $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

VERILATOR_LINT := --lint-only -Wall $(LINT_WAIVERS) -f $(SIM_FILES)
# slang runs -Wextra rather than -Weverything. -Weverything adds sign-conversion
# and operand-type warnings on the deliberate mixed-width arithmetic throughout
# the RTL, and Verilator -Wall already checks widths.
SLANG_LINT := -Wextra -Werror -f $(SIM_FILES)

# slang waivers. The packages hold every shared constant, type and function,
# and each unit uses only its own subset of them.
SLANG_LINT += -Wno-unused-package-parameter
SLANG_LINT += -Wno-unused-package-typedef
SLANG_LINT += -Wno-unused-package-subroutine

# Verilator needs unused bits gathered into unused_* signals, which slang then
# reports as set and never read. Verilator's UNUSEDSIGNAL does this check.
SLANG_LINT += -Wno-unused-but-set-variable

# A width cast to a parameter, such as ProductWidth'(1), is reported as
# useless in any build where that parameter happens to be 32.
SLANG_LINT += -Wno-useless-cast

# Some unique cases keep a default arm so that an unreachable value still has a
# defined outcome in synthesis, which slang reports as redundant.
SLANG_LINT += -Wno-case-redundant-default

# Builds: full, reduced, and pnr-<unit> for every layout wrapper at its size
# in syn/pnr/units.txt. A wrapper build adds the wrappers and their waivers.
comma := ,
PNR_UNITS := $(shell awk '!/^\#/ && NF { print $$1 }' syn/pnr/units.txt)
BUILDS := full reduced $(addprefix pnr-,$(PNR_UNITS))
reduced_PARAMS := $(REDUCED_PARAMS)
pnr_params = $(filter-out -,$(subst $(comma), ,$(shell awk '$$1 == "$(1)" { print $$2 }' syn/pnr/units.txt)))
build_top = $(if $(filter pnr-%,$1),ndb_pnr_$(1:pnr-%=%),$(TOP))
build_params = $(if $(filter pnr-%,$1),$(call pnr_params,$(1:pnr-%=%)),$($1_PARAMS))
build_files = $(if $(filter pnr-%,$1),syn/pnr/ndb_pnr_wrap.sv)
build_waivers = $(if $(filter pnr-%,$1),syn/pnr/lint_waivers.vlt)

LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG := $(addprefix lint-slang-,$(BUILDS))

TEST_DIRS := model tb engine_tb tb_cascade records_tb chain_tb
TESTS := $(addprefix test-,$(TEST_DIRS))

.PHONY: all lint elab test formal model synth synth-reduced gates mutants mutants-ci clean
.PHONY: pnr
.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) lint-header $(TESTS)

all: lint elab test

# Lint
lint: $(LINT_VERILATOR) $(LINT_SLANG) lint-header

$(LINT_VERILATOR): lint-verilator-%:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) $(VERILATOR_LINT) $(call build_waivers,$*) $(call build_files,$*) --top-module $(call build_top,$*) \
	  $(addprefix -G,$(call build_params,$*)) 2>&1 | tee $(BUILD)/lint/verilator-$*.log

$(LINT_SLANG): lint-slang-%:
	@mkdir -p $(BUILD)/lint
	$(SLANG) $(SLANG_LINT) $(call build_files,$*) --top $(call build_top,$*) \
	  $(addprefix -G ,$(call build_params,$*)) 2>&1 | tee $(BUILD)/lint/slang-$*.log

# The firmware's register header must compile cleanly as C and as C++, and
# dv/ndb_regs_check.c fails to compile on a value that differs from the
# specification
lint-header:
	gcc -std=c99 -pedantic -Wall -Wextra -Werror -Iinclude -fsyntax-only -x c dv/ndb_regs_check.c
	g++ -std=c++11 -pedantic -Wall -Wextra -Werror -Iinclude -fsyntax-only -x c++ dv/ndb_regs_check.c

# Elaboration, one Yosys run per build, side by side under make -j
ELAB := $(addprefix elab-,$(BUILDS))
.PHONY: $(ELAB)

elab: $(ELAB)

$(ELAB): elab-%:
	@for lib in $(MACRO_LIBS); do \
	  test -f "$$lib" || { echo "elab: macro Liberty $$lib not found, set FLOW_HOME" >&2; exit 1; }; \
	done
	@mkdir -p $(BUILD)/elab
	ELAB_TOP=$(call build_top,$*) ELAB_SOURCES="-f $(RTL_FILES) $(call build_files,$*)" \
	  ELAB_PARAMS="$(call build_params,$*)" ELAB_LIBS="$(MACRO_LIBS)" ELAB_BUILD=$* \
	  ELAB_DIR=$(BUILD)/elab TMPDIR=/tmp \
	  $(YOSYS) -q -l $(BUILD)/elab/elab-$*.log -c syn/elab.tcl || \
	  { grep -E -i -A3 'error|warning|undriven' $(BUILD)/elab/elab-$*.log | head -60; exit 1; }
	@grep '^== ' $(BUILD)/elab/elab-$*.log

# Tests
test: $(TESTS)

$(TESTS): test-%:
	@test -f dv/$*/Makefile || { echo "test: dv/$*/Makefile is missing" >&2; exit 1; }
	$(MAKE) -C dv/$* test JOBS=$(JOBS)

# Tests of dv/tb/xinit_tests.txt with three X-initialization seeds each, on
# the reduced build. CI runs them at full size on the build of make test
# (XINIT_BUILD=build/tb XINIT_PARAMS=).
XINIT_PARAMS ?= $(addprefix -G,$(REDUCED_PARAMS))
XINIT_BUILD ?= $(BUILD)/tb_xinit

.PHONY: xinit
xinit:
	$(MAKE) -C dv/tb build BUILD=$(abspath $(XINIT_BUILD)) PARAMS="$(XINIT_PARAMS)" COVERAGE= \
	  JOBS=$(JOBS)
	$(PYTHON) scripts/xinit.py --sim $(XINIT_BUILD)/Vndb_tb_top --logs $(XINIT_BUILD)/logs \
	  --jobs $(JOBS)

# Line, branch and cover-point coverage of the shipped RTL, merged from the
# data files that the test runs leave beside their logs. Of the multi-chip
# tests only the small build carries counters.
.PHONY: coverage
coverage: test-tb test-engine_tb test-tb_cascade test-records_tb
	$(PYTHON) dv/coverage/coverage.py --root . --suite dv/tb=build/tb/logs \
	  --suite dv/engine_tb=build/engine_tb/logs \
	  --suite dv/tb_cascade:small=build/tb_cascade_small/logs \
	  --suite dv/records_tb=build/records_tb/logs --out $(BUILD)/coverage

# Full-size synthesis and slow-corner timing, writes syn/results.rst
synth:
	SYNTH_BUILD=$(BUILD)/synth bash syn/run_synth.sh

# Layout of the units at reduced sizes, writes syn/pnr_results.rst
# (UNITS="schedule regs" for a subset, PNR_MAX_CORES caps the cores per run)
pnr:
	PNR_BUILD=$(BUILD)/pnr bash syn/run_pnr.sh

# The same flow on the reduced build, writes syn/results_reduced.rst
synth-reduced:
	SYNTH_BUILD=$(BUILD)/synth_reduced SYNTH_REPORT=syn/results_reduced.rst \
	  SYNTH_TOP_PARAMS="$(REDUCED_PARAMS)" \
	  SYNTH_BACKGROUND_UNITS="engine combiner" bash syn/run_synth.sh

# Gate-level checks on a flat netlist of the reduced build, outside CI
gates:
	$(MAKE) -C dv/gates gates BUILD=$(abspath $(BUILD))/gates

# Formal proofs, small builds of single units
formal:
	$(MAKE) -C formal BUILD=$(abspath $(BUILD))/formal

# Murphi model of the cascade record protocol, outside CI, needs rumur
model:
	$(MAKE) -C formal/murphi BUILD=$(abspath $(BUILD))/model

# Mutants, deliberate test bugs applied to copies under build/mutants
MUTANTS := $(PYTHON) scripts/mutants.py
MUTANT_OPTIONS := --jobs $(JOBS) --reduced "$(REDUCED_PARAMS)"

mutants:
	$(MUTANTS) run $(MUTANT_OPTIONS)

mutants-ci:
	$(MUTANTS) run --ci $(MUTANT_OPTIONS)

clean:
	rm -rf $(BUILD)
