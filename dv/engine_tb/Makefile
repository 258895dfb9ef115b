# Adaptation engine testbench: make build, make test
REPO ?= $(abspath ../..)
BUILD ?= $(REPO)/build/engine_tb
JOBS ?= 2
TIMEOUT ?= 900
SEED ?= 1

TESTS := $(shell sed -e 's/\#.*//' tests.txt)
KNOWN := known_fail.txt
SIM := $(BUILD)/Vndb_engine_tb
LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TESTS)))

# These tests run a second time with other random initial values. Both runs
# must draw the same random numbers and give the same outputs clock for clock.
REPEAT := $(filter bitexact_wa reset_midflight guard_soft_reset,$(TESTS))
REPEAT_SEED := $(shell echo $$(($(SEED) + 1)))
REPEAT_LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .repeat.log,$(REPEAT)))

# Line, branch and cover-property counts, one data file per test beside its log
COVERAGE ?= --coverage-line --coverage-user $(REPO)/dv/coverage/coverage.vlt
COVERAGE_DATA := $(LOGS:.log=.dat)

# The engine cluster and what it instantiates, with its own checkers only
ENGINE_UNITS := ndb_engine ndb_adapt ndb_adapt_tail ndb_recip ndb_cstore ndb_commit ndb_snapshot \
                ndb_adapt_contrib ndb_adapt_hold ndb_ram_sp ndb_sat_counter
RTL := $(REPO)/rtl/pkg/ndb_pkg.sv $(REPO)/rtl/pkg/ndb_regmap_pkg.sv $(REPO)/rtl/cascade/ndb_cascade_pkg.sv $(wildcard $(REPO)/rtl/if/*.sv) \
       $(wildcard $(REPO)/rtl/common/*.sv) $(REPO)/rtl/adapt/ndb_adapt_pkg.sv \
       $(filter-out %/ndb_adapt_pkg.sv,$(wildcard $(REPO)/rtl/adapt/*.sv)) \
       $(REPO)/dv/models/fakeram7_256x256.sv
CHECKERS := $(wildcard $(foreach unit,$(ENGINE_UNITS),$(REPO)/rtl/assert/$(unit)_chk.sv))
TB := $(addprefix $(REPO)/dv/engine_tb/,ndb_engine_tb_if.sv ndb_engine_tb_pkg.sv ndb_engine_env_pkg.sv \
        ndb_engine_tb.sv)
CSRC := $(REPO)/dv/engine_tb/ndb_engine_dpi.c $(REPO)/dv/model/ndb_engine_model.c \
        $(REPO)/dv/model/ndb_cascade_adapt.c $(REPO)/dv/model/ndb_scene.c
BIND := $(BUILD)/ndb_engine_bind.sv

CLIB := $(BUILD)/c/libndb_engine_tb.a
CFLAGS := -O2 -std=c11 -Wall -Wextra -I$(REPO)/dv/model

VFLAGS := --binary --timing --timescale 1ns/1ps --assert -O3 -j $(JOBS) -Wno-fatal \
          --x-assign unique --x-initial unique --top-module ndb_engine_tb -Mdir $(BUILD)/obj \
          -o $(SIM) -LDFLAGS -lm $(COVERAGE)

.PHONY: build test clean

build: $(SIM)

$(SIM): $(REPO)/dv/coverage/coverage.vlt

# bind lines of the engine's units only, the others' modules are not built here
$(BIND): $(wildcard $(REPO)/rtl/assert/ndb_bind.sv)
	@mkdir -p $(@D)
	@awk -v units='$(ENGINE_UNITS)' \
	  'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep[list[i]] = 1 } \
	   $$1 == "bind" { copy = ($$2 in keep) } copy { print } /;/ { copy = 0 }' \
	  $(REPO)/rtl/assert/ndb_bind.sv > $@

# The model is C, which Verilator would compile as C++, so it goes in as a library
$(CLIB): $(CSRC) $(REPO)/dv/model/ndb_engine_model.h $(REPO)/dv/model/ndb_cascade_adapt.h \
         $(REPO)/dv/model/ndb_scene.h
	@mkdir -p $(@D)
	@for f in $(CSRC); do gcc $(CFLAGS) -c $$f -o $(@D)/$$(basename $$f .c).o || exit 1; done
	@rm -f $@
	@ar rcs $@ $(patsubst %.c,$(@D)/%.o,$(notdir $(CSRC)))

# Verilator's own makefile links the model library without depending on it, so
# the old binary is removed to have a changed model linked in
$(SIM): $(RTL) $(CHECKERS) $(TB) $(BIND) $(CLIB)
	@mkdir -p $(BUILD)
	@rm -f $@
	@echo "verilator, log in $(BUILD)/build.log"
	@verilator $(VFLAGS) $(RTL) $(CHECKERS) $(BIND) $(TB) $(CLIB) > $(BUILD)/build.log 2>&1 || \
	  { grep -E '%Error' $(BUILD)/build.log | head -20; tail -5 $(BUILD)/build.log; exit 1; }

test: build
	@rm -f $(LOGS) $(COVERAGE_DATA) $(REPEAT_LOGS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(LOGS) $(REPEAT_LOGS)
	@passed=0; failed=0; blocking=0; \
	for t in $(TESTS); do \
	  log=$(BUILD)/logs/$$t.log; \
	  reason=$$(sed -e 's/#.*//' $(KNOWN) | awk -v t=$$t '$$1 == t { $$1 = ""; sub(/^ /, ""); print }'); \
	  if grep -q "^TEST RESULT: PASS $$t$$" $$log && grep -q "^simulator exit 0$$" $$log; then \
	    passed=$$((passed + 1)); echo "PASS $$t"; \
	    if [ -n "$$reason" ]; then echo "  note: listed as a known failure but passed"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ -n "$$reason" ]; then echo "FAIL $$t (known issue: $$reason)"; \
	    else echo "FAIL $$t"; blocking=$$((blocking + 1)); fi; \
	    grep -E "^(ERROR|TEST RESULT|simulator exit)|%Error" $$log | head -5 | sed -e 's/^/  /'; \
	  fi; \
	done; \
	for t in $(REPEAT); do \
	  log=$(BUILD)/logs/$$t.log; again=$(BUILD)/logs/$$t.repeat.log; \
	  first=$$(grep -E '^(stimulus|output) digest ' $$log); \
	  second=$$(grep -E '^(stimulus|output) digest ' $$again); \
	  if grep -q "^TEST RESULT: PASS $$t$$" $$again && grep -q "^simulator exit 0$$" $$again && \
	     [ $$(echo "$$first" | grep -c digest) -eq 2 ] && [ "$$first" = "$$second" ]; then \
	    passed=$$((passed + 1)); echo "PASS $$t again with seed $(REPEAT_SEED), same digests"; \
	  else \
	    failed=$$((failed + 1)); blocking=$$((blocking + 1)); \
	    echo "FAIL $$t again with seed $(REPEAT_SEED)"; \
	    echo "$$first" | sed -e 's/^/  seed $(SEED): /'; \
	    echo "$$second" | sed -e 's/^/  seed $(REPEAT_SEED): /'; \
	    grep -E "^(ERROR|TEST RESULT|simulator exit)|%Error" $$again | head -5 | sed -e 's/^/  /'; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$blocking -eq 0 ]

$(BUILD)/logs/%.repeat.log: $(SIM)
	@mkdir -p $(@D)
	@cd $(BUILD) && timeout $(TIMEOUT) $(SIM) +TEST=$* +verilator+rand+reset+2 +verilator+seed+$(REPEAT_SEED) \
	  +verilator+coverage+file+$(@:.log=.dat) > $@ 2>&1; echo "simulator exit $$?" >> $@

$(BUILD)/logs/%.log: $(SIM)
	@mkdir -p $(@D)
	@cd $(BUILD) && timeout $(TIMEOUT) $(SIM) +TEST=$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(@:.log=.dat) > $@ 2>&1; echo "simulator exit $$?" >> $@

clean:
	rm -rf $(BUILD)
