# Cascade chain testbench: make build, make test
REPO ?= $(abspath ../..)
BUILD ?= $(REPO)/build/chain_tb
JOBS ?= 2
TIMEOUT ?= 1800
SEED ?= 1
MAX_CYCLES ?= 5000000

TESTS := $(shell sed -e 's/\#.*//' tests.txt)
KNOWN := known_fail.txt
SIM := $(BUILD)/Vndb_chain_tb
LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TESTS)))

RTL := $(REPO)/rtl/pkg/ndb_pkg.sv $(REPO)/rtl/pkg/ndb_regmap_pkg.sv $(REPO)/rtl/cascade/ndb_cascade_pkg.sv \
       $(wildcard $(REPO)/rtl/if/*.sv) $(wildcard $(REPO)/rtl/common/*.sv) $(REPO)/rtl/adapt/ndb_adapt_pkg.sv \
       $(filter-out %/ndb_adapt_pkg.sv,$(wildcard $(REPO)/rtl/adapt/*.sv)) \
       $(filter-out %/ndb_cascade_pkg.sv,$(wildcard $(REPO)/rtl/cascade/*.sv)) $(REPO)/dv/models/fakeram7_256x256.sv
# Assertion checkers of the units built here, bound as in the top level
UNITS := ndb_engine ndb_adapt ndb_adapt_tail ndb_adapt_contrib ndb_adapt_hold ndb_recip ndb_cstore \
         ndb_commit ndb_cascade_records ndb_ram_sp ndb_sat_counter
CHECKERS := $(wildcard $(foreach unit,$(UNITS),$(REPO)/rtl/assert/$(unit)_chk.sv))
CHECKERS += $(REPO)/rtl/assert/ndb_cascade_power_up.sv
BIND := $(BUILD)/ndb_chain_bind.sv
TB := $(addprefix $(REPO)/dv/chain_tb/,ndb_chain_tb_if.sv ndb_chain_model_pkg.sv ndb_chain_env_pkg.sv \
        ndb_chain_tb.sv)
TB_INC := $(REPO)/dv/chain_tb/ndb_chain_tests.svh
CSRC := $(REPO)/dv/chain_tb/ndb_chain_dpi.c $(REPO)/dv/model/ndb_cascade_adapt.c \
        $(REPO)/dv/model/ndb_cascade_scene.c $(REPO)/dv/model/ndb_cascade_optimum.c \
        $(REPO)/dv/model/ndb_engine_model.c $(REPO)/dv/model/ndb_scene.c
CHDR := $(wildcard $(REPO)/dv/model/*.h)

CLIB := $(BUILD)/c/libndb_chain_tb.a
CFLAGS := -O2 -std=c11 -Wall -Wextra -I$(REPO)/dv/model

VFLAGS := --binary --timing --timescale 1ns/1ps --assert -O3 -j $(JOBS) -Wno-fatal \
          --x-assign unique --x-initial unique --top-module ndb_chain_tb -Mdir $(BUILD)/obj \
          -I$(REPO)/dv/chain_tb -o $(SIM) -LDFLAGS -lm

.PHONY: build test clean

build: $(SIM)

# The model is C, which Verilator would compile as C++, so it goes in as a library
$(CLIB): $(CSRC) $(CHDR)
	@mkdir -p $(@D)
	@for f in $(CSRC); do gcc $(CFLAGS) -c $$f -o $(@D)/$$(basename $$f .c).o || exit 1; done
	@rm -f $@
	@ar rcs $@ $(patsubst %.c,$(@D)/%.o,$(notdir $(CSRC)))

$(BIND): $(wildcard $(REPO)/rtl/assert/ndb_bind.sv)
	@mkdir -p $(@D)
	@awk -v units='$(UNITS)' \
	  'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep[list[i]] = 1 } \
	   $$1 == "bind" { copy = ($$2 in keep) } copy { print } /;/ { copy = 0 }' \
	  $(REPO)/rtl/assert/ndb_bind.sv > $@

# Verilator's makefile does not depend on the library, so the old binary goes first
$(SIM): $(RTL) $(CHECKERS) $(BIND) $(TB) $(TB_INC) $(CLIB)
	@mkdir -p $(BUILD)
	@rm -f $@
	@echo "verilator, log in $(BUILD)/build.log"
	@verilator $(VFLAGS) $(RTL) $(CHECKERS) $(BIND) $(TB) $(CLIB) > $(BUILD)/build.log 2>&1 || \
	  { grep -E '%Error' $(BUILD)/build.log | head -20; tail -5 $(BUILD)/build.log; exit 1; }

test: build
	@rm -f $(LOGS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(LOGS)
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
	echo "$$passed passed, $$failed failed"; \
	[ $$blocking -eq 0 ]

$(BUILD)/logs/%.log: $(SIM)
	@mkdir -p $(@D)
	@cd $(BUILD) && timeout $(TIMEOUT) $(SIM) +TEST=$* +MAX_CYCLES=$(MAX_CYCLES) +verilator+rand+reset+2 \
	  +verilator+seed+$(SEED) > $@ 2>&1; echo "simulator exit $$?" >> $@

clean:
	rm -rf $(BUILD)
