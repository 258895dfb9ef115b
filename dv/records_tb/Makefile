# Cascade record path testbench: make build, make test
REPO ?= $(abspath ../..)
BUILD ?= $(REPO)/build/records_tb
JOBS ?= 2
TIMEOUT ?= 600
SEED ?= 1
NUM_BEAM ?= 4

TESTS := $(shell sed -e 's/\#.*//' tests.txt)
KNOWN := known_fail.txt
SIM := $(BUILD)/Vndb_records_tb
LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TESTS)))

COVERAGE ?= --coverage-line --coverage-user $(REPO)/dv/coverage/coverage.vlt

# The record unit and the cascade's other units, of which only those that it
# instantiates are built. Checkers are bound to the record units only, the
# beam path units have their own testbench.
BEAM_PATH := ndb_cascade ndb_cascade_pkg ndb_cascade_rx ndb_cascade_delay ndb_cascade_elastic \
             ndb_cascade_sum
CASCADE_RTL := $(filter-out $(REPO)/rtl/cascade/ndb_cascade_pkg.sv,$(wildcard $(REPO)/rtl/cascade/*.sv))
RECORD_UNITS := $(filter-out $(BEAM_PATH),$(basename $(notdir $(CASCADE_RTL)))) ndb_sat_counter \
                ndb_ram_sp ndb_ram_2p
RTL := $(REPO)/rtl/pkg/ndb_pkg.sv $(REPO)/rtl/pkg/ndb_regmap_pkg.sv $(REPO)/rtl/cascade/ndb_cascade_pkg.sv \
       $(wildcard $(REPO)/rtl/if/*.sv) $(wildcard $(REPO)/rtl/common/*.sv) $(CASCADE_RTL)
CHECKERS := $(wildcard $(foreach unit,$(RECORD_UNITS),$(REPO)/rtl/assert/$(unit)_chk.sv))
CHECKERS += $(REPO)/rtl/assert/ndb_cascade_power_up.sv
TB_DIR := $(REPO)/dv/records_tb
TB := $(addprefix $(TB_DIR)/,ndb_records_tb_pkg.sv ndb_records_tb_if.sv ndb_records_env_pkg.sv \
        ndb_records_tb.sv)
CSRC := $(TB_DIR)/ndb_records_dpi.c $(REPO)/dv/model/ndb_cascade_adapt.c \
        $(REPO)/dv/model/ndb_engine_model.c
BIND := $(BUILD)/ndb_records_bind.sv

CLIB := $(BUILD)/c/libndb_records_tb.a
CFLAGS := -O2 -std=c11 -Wall -Wextra -I$(REPO)/dv/model

VFLAGS := --binary --timing --timescale 1ns/1ps --assert -O2 -j $(JOBS) -Wno-fatal \
          --x-assign unique --x-initial unique --top-module ndb_records_tb \
          -Wno-lint -Wno-style -GNumBeam=$(NUM_BEAM) -Mdir $(BUILD)/obj -o $(SIM) -LDFLAGS -lm $(COVERAGE)

.PHONY: build test suite clean

build: $(SIM)

# Every test at NumBeam = 4 with coverage, then again at NumBeam = 2
test:
	@status=0; \
	$(MAKE) --no-print-directory suite || status=1; \
	echo "NumBeam = 2:"; \
	$(MAKE) --no-print-directory suite NUM_BEAM=2 BUILD=$(BUILD)_nb2 COVERAGE= || status=1; \
	exit $$status

$(SIM): $(REPO)/dv/coverage/coverage.vlt

# bind lines of the record units only
$(BIND): $(wildcard $(REPO)/rtl/assert/ndb_bind.sv)
	@mkdir -p $(@D)
	@awk -v units='$(RECORD_UNITS)' \
	  'BEGIN { n = split(units, list, " "); for (i = 1; i <= n; i++) keep[list[i]] = 1 } \
	   $$1 == "bind" { copy = ($$2 in keep) } copy { print } /;/ { copy = 0 }' \
	  $(REPO)/rtl/assert/ndb_bind.sv > $@

# The model is C, which Verilator would compile as C++, so it goes in as a library
$(CLIB): $(CSRC) $(wildcard $(REPO)/dv/model/*.h)
	@mkdir -p $(@D)
	@for f in $(CSRC); do gcc $(CFLAGS) -c $$f -o $(@D)/$$(basename $$f .c).o || exit 1; done
	@rm -f $@
	@ar rcs $@ $(patsubst %.c,$(@D)/%.o,$(notdir $(CSRC)))

# Verilator's makefile links the library without depending on it, so the old
# binary is removed to have a changed model linked in
$(SIM): $(RTL) $(CHECKERS) $(TB) $(BIND) $(CLIB)
	@mkdir -p $(BUILD)
	@rm -f $@
	@test -f $(REPO)/rtl/cascade/ndb_cascade_records.sv || \
	  { echo "records_tb: rtl/cascade/ndb_cascade_records.sv not found"; exit 1; }
	@echo "verilator, log in $(BUILD)/build.log"
	@verilator $(VFLAGS) $(RTL) $(CHECKERS) $(BIND) $(TB) $(CLIB) > $(BUILD)/build.log 2>&1 || \
	  { grep -E '%Error' $(BUILD)/build.log | head -20; tail -5 $(BUILD)/build.log; exit 1; }

suite: build
	@rm -f $(LOGS) $(LOGS:.log=.dat)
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
	@cd $(BUILD) && timeout $(TIMEOUT) $(SIM) +TEST=$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  +verilator+coverage+file+$(@:.log=.dat) > $@ 2>&1; echo "simulator exit $$?" >> $@

clean:
	rm -rf $(BUILD)
