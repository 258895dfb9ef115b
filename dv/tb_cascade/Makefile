# Narmada-DBF multi-chip testbench: two full-size chips, or four reduced chips

ROOT ?= $(abspath ../..)
JOBS ?= 2
TIMEOUT ?= 1200
VERILATOR ?= verilator

TB_DIR := $(ROOT)/dv/tb
CAS_DIR := $(ROOT)/dv/tb_cascade
MODEL_DIR := $(ROOT)/dv/model

# full: two chips of 16 elements and 4 beams, small: four chips of 4 elements and 1 beam
BUILD_full ?= $(ROOT)/build/tb_cascade_full
BUILD_small ?= $(ROOT)/build/tb_cascade_small
# Extra Verilator options of both builds
PARAMS ?=

PARAMS_full := -GNumChips=2
PARAMS_small := -GNumChips=4 -GNumElem=4 -GNumBeam=1

# Line, branch and cover-property counts in the small build only, one data
# file per test beside its log. The full build would double its compile time.
COVERAGE ?= --coverage-line --coverage-user $(ROOT)/dv/coverage/coverage.vlt
COVERAGE_small := $(COVERAGE)
COVERAGE_full :=

TB := $(TB_DIR)/ndb_tb_if.sv $(TB_DIR)/ndb_tb_pkg.sv $(TB_DIR)/ndb_tb_protocol.sv \
      $(CAS_DIR)/ndb_cascade_tb_if.sv $(CAS_DIR)/ndb_cascade_tb_pkg.sv $(CAS_DIR)/ndb_cascade_tb_top.sv
TB_CLASSES := $(filter-out $(TB),$(wildcard $(TB_DIR)/*.sv) $(wildcard $(CAS_DIR)/*.sv))
CSRC := $(MODEL_DIR)/ndb_model.c $(MODEL_DIR)/ndb_dpi.c $(MODEL_DIR)/ndb_scene.c \
        $(MODEL_DIR)/ndb_cal_model.c $(MODEL_DIR)/ndb_engine_model.c $(MODEL_DIR)/ndb_dpi_adapt.c \
        $(MODEL_DIR)/ndb_cascade_model.c $(MODEL_DIR)/ndb_cascade_optimum.c \
        $(MODEL_DIR)/ndb_cascade_adapt.c $(CAS_DIR)/ndb_cascade_dpi.c $(CAS_DIR)/ndb_cascade_adapt_dpi.c
CHDR := $(wildcard $(MODEL_DIR)/*.h)
CC ?= gcc
CFLAGS_MODEL := -std=c99 -O2 -Wall -I$(MODEL_DIR)

RTL_LIST := $(ROOT)/rtl/ndb_sim.f
RTL := $(shell sed -e 's/\#.*//' $(ROOT)/rtl/ndb.f $(RTL_LIST) 2>/dev/null | grep -v '^ *-' | \
         sed -e 's|^ *|$(ROOT)/|')

# Tests are "name seed build" lines, known failures "name reason" lines
TEST_LIST := $(CAS_DIR)/tests.txt
KNOWN := $(CAS_DIR)/known_fail.txt
TESTS := $(shell sed -e 's/\#.*//' $(TEST_LIST) | awk 'NF { print $$1 "." $$3 }')

# Builds that the selected tests need (make test TESTS=cas_roles.small builds only small)
SIZES := $(sort $(patsubst .%,%,$(suffix $(TESTS))))

VFLAGS := --binary --timing --assert -O2 -j $(JOBS) --x-assign unique --x-initial unique \
          --timescale 1ps/1ps --top-module ndb_cascade_tb_top -I$(TB_DIR) -I$(CAS_DIR) \
          -Wno-fatal -Wno-lint -Wno-style -LDFLAGS -lm

.PHONY: build build-full build-small test clean

build: $(addprefix build-,$(SIZES))

build-full: $(BUILD_full)/Vndb_cascade_tb_top
build-small: $(BUILD_small)/Vndb_cascade_tb_top

$(BUILD_small)/Vndb_cascade_tb_top: $(ROOT)/dv/coverage/coverage.vlt

$(ROOT)/build/tb_cascade_%/Vndb_cascade_tb_top: $(RTL) $(TB) $(TB_CLASSES) $(CSRC) $(CHDR)
	@mkdir -p $(@D)/cobj
	@rm -f $@
	@for f in $(CSRC); do $(CC) $(CFLAGS_MODEL) -c $$f -o $(@D)/cobj/$$(basename $$f .c).o || exit 1; done
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) $(PARAMS) $(PARAMS_$*) $(COVERAGE_$*) -Mdir $(@D)/obj -o $@ \
	  -f $(RTL_LIST) $(TB) $(@D)/cobj/*.o

# One test: make run TEST=cas_bitexact SIZE=small SEED=1
SIZE ?= small
SEED ?= 1
run: $(ROOT)/build/tb_cascade_$(SIZE)/Vndb_cascade_tb_top
	cd $(ROOT)/build/tb_cascade_$(SIZE) && ./Vndb_cascade_tb_top +TEST=$(TEST) +SEED=$(SEED)

test: build
	@passed=0; failed=0; blocking=0; \
	for entry in $(TESTS); do \
	  t=$${entry%.*}; size=$${entry##*.}; dir=$(ROOT)/build/tb_cascade_$$size; \
	  seed=$$(sed -e 's/#.*//' $(TEST_LIST) | awk -v t=$$t -v s=$$size '$$1 == t && $$3 == s { print $$2 }'); \
	  log=$$dir/logs/$$t.log; mkdir -p $$dir/logs; rm -f $$log $${log%.log}.dat; \
	  (cd $$dir && timeout $(TIMEOUT) ./Vndb_cascade_tb_top +TEST=$$t +SEED=$$seed \
	     +verilator+coverage+file+$${log%.log}.dat > $$log 2>&1; \
	   echo "simulator exit $$?" >> $$log); \
	  reason=$$(sed -e 's/#.*//' $(KNOWN) | awk -v t=$$entry '$$1 == t { $$1 = ""; sub(/^ +/, ""); print }'); \
	  if grep -q "^TEST $$t PASSED$$" $$log && grep -q "^simulator exit 0$$" $$log; then \
	    passed=$$((passed + 1)); echo "PASS $$entry"; \
	    if [ -n "$$reason" ]; then echo "  note: listed in known_fail.txt but passed"; fi; \
	  else \
	    failed=$$((failed + 1)); \
	    if [ -n "$$reason" ]; then echo "FAIL $$entry (known failure: $$reason)"; \
	    else echo "FAIL $$entry"; blocking=$$((blocking + 1)); fi; \
	    grep -E "ERROR|TEST |simulator exit" $$log | head -6 | sed -e 's/^/  /'; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$blocking -eq 0 ]

clean:
	rm -rf $(BUILD_full) $(BUILD_small)
