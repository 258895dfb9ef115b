# Narmada-DBF top-level testbench: make build, make test

ROOT ?= $(abspath ../..)
BUILD ?= $(ROOT)/build/tb
JOBS ?= 2
# Wall-clock limit per test. The longest covariance restart tests took about
# 200 s on a loaded machine with coverage counters, so the limit leaves room
# for a two-core CI machine.
TIMEOUT ?= 600
VERILATOR ?= verilator

# Extra Verilator options, for example -GNumElem=4 -GNumBeam=1 while developing
PARAMS ?=

# Line, branch and cover-property counts, one data file per test beside its log
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage/coverage.vlt

SIM := $(BUILD)/Vndb_tb_top
TB_DIR := $(ROOT)/dv/tb
MODEL_DIR := $(ROOT)/dv/model

TB := $(TB_DIR)/ndb_tb_if.sv $(TB_DIR)/ndb_tb_pkg.sv $(TB_DIR)/ndb_tb_protocol.sv \
      $(TB_DIR)/ndb_tb_top.sv
TB_CLASSES := $(filter-out $(TB),$(wildcard $(TB_DIR)/*.sv))
CSRC := $(MODEL_DIR)/ndb_model.c $(MODEL_DIR)/ndb_dpi.c $(MODEL_DIR)/ndb_scene.c \
        $(MODEL_DIR)/ndb_cal_model.c $(MODEL_DIR)/ndb_engine_model.c $(MODEL_DIR)/ndb_dpi_adapt.c
CHDR := $(MODEL_DIR)/ndb_model.h $(MODEL_DIR)/ndb_scene.h $(MODEL_DIR)/ndb_dpi.h \
        $(MODEL_DIR)/ndb_engine_model.h
CC ?= gcc
CFLAGS_MODEL := -std=c99 -O2 -Wall -I$(MODEL_DIR)

# The model is C99 with complex.h, so it is compiled here and linked as objects
COBJ := $(patsubst $(MODEL_DIR)/%.c,$(BUILD)/cobj/%.o,$(CSRC))
RTL_LIST := $(ROOT)/rtl/ndb_sim.f
RTL := $(shell sed -e 's/\#.*//' $(ROOT)/rtl/ndb.f $(RTL_LIST) 2>/dev/null | grep -v '^ *-' | \
         sed -e 's|^ *|$(ROOT)/|')

# Tests are "name seed" lines, known failures "name reason" lines
TEST_LIST := $(TB_DIR)/tests.txt
KNOWN := $(TB_DIR)/known_fail.txt
TESTS := $(shell sed -e 's/\#.*//' $(TEST_LIST) | awk 'NF { print $$1 }')
LOGS := $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TESTS)))
COVERAGE_DATA := $(LOGS:.log=.dat)

VFLAGS := --binary --timing --assert -O2 -j $(JOBS) --x-assign unique --x-initial unique \
          --timescale 1ps/1ps \
          --top-module ndb_tb_top -Mdir $(BUILD)/obj -o $(SIM) -I$(TB_DIR) \
          -Wno-fatal -Wno-lint -Wno-style \
          -LDFLAGS -lm $(COVERAGE)

.PHONY: build test clean

build: $(SIM)

$(SIM): $(ROOT)/dv/coverage/coverage.vlt

# The RTL list paths are relative to the repository root
$(SIM): $(RTL) $(TB) $(TB_CLASSES) $(COBJ)
	@mkdir -p $(BUILD)
	@rm -f $(SIM)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(PARAMS) -f $(RTL_LIST) $(TB) $(COBJ)

$(BUILD)/cobj/%.o: $(MODEL_DIR)/%.c $(CHDR)
	@mkdir -p $(@D)
	$(CC) $(CFLAGS_MODEL) -c $< -o $@

test: build
	@rm -f $(LOGS) $(COVERAGE_DATA)
	@sed -e 's/#.*//' $(KNOWN) | awk 'NF == 1 { print "known_fail.txt: " $$1 " has no reason"; bad = 1 } \
	  END { exit bad }'
	@$(MAKE) --no-print-directory -j$(JOBS) $(LOGS)
	@passed=0; failed=0; blocking=0; \
	for t in $(TESTS); do \
	  log=$(BUILD)/logs/$$t.log; \
	  reason=$$(sed -e 's/#.*//' $(KNOWN) | awk -v t=$$t '$$1 == t { $$1 = ""; sub(/^ +/, ""); print }'); \
	  if grep -q "^TEST $$t PASSED$$" $$log && grep -q "^simulator exit 0$$" $$log; then \
	    passed=$$((passed + 1)); echo "PASS $$t"; \
	    if [ -n "$$reason" ]; then echo "  note: listed in known_fail.txt but passed"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ -n "$$reason" ]; then echo "FAIL $$t (known failure: $$reason)"; \
	    else echo "FAIL $$t"; blocking=$$((blocking + 1)); fi; \
	    grep -E "ERROR|Error|TEST |simulator exit" $$log | head -6 | sed -e 's/^/  /'; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$blocking -eq 0 ]

$(BUILD)/logs/%.log: $(SIM)
	@mkdir -p $(@D)
	@seed=$$(sed -e 's/#.*//' $(TEST_LIST) | awk -v t=$* '$$1 == t { print $$2 }'); \
	cd $(BUILD) && timeout $(TIMEOUT) $(SIM) +TEST=$* +SEED=$$seed +verilator+rand+reset+2 \
	  +verilator+seed+$$seed +verilator+coverage+file+$(@:.log=.dat) > $@ 2>&1; \
	  echo "simulator exit $$?" >> $@

clean:
	rm -rf $(BUILD)
