# Narmada-DBF gate-level checks on a netlist of the reduced build: make gates

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT ?= $(abspath ../..)
BUILD ?= $(ROOT)/build/gates
JOBS ?= 2
VERILATOR ?= verilator
YOSYS ?= yosys
IVERILOG ?= iverilog
VVP ?= vvp
CC ?= gcc

NUM_ELEM := 1
NUM_BEAM := 1
CAP_ROWS := 256

# Test and length of the netlist run against the reference model
GATE_TEST := uc2_bitexact_small
GATE_SEED := 148
GATE_CLOCKS ?= 600
GATE_TIMEOUT ?= 3600
REVISION ?= $(shell git -C $(ROOT) describe --always --dirty 2>/dev/null || echo unknown)

PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
NLDM := $(PLATFORM_DIR)/lib/NLDM
CELL_VERILOG_DIR := $(PLATFORM_DIR)/verilog/stdcell
CELL_GROUPS := AO INVBUF OA SIMPLE
CELL_LIBS := $(foreach group,$(CELL_GROUPS),$(BUILD)/lib/asap7sc7p5t_$(group)_RVT_SS.lib)
DFF_LIB := $(NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
MACRO_LIB := $(NLDM)/fakeram7_256x256.lib $(NLDM)/fakeregfile_128x64.lib

# The platform's own cell models, as shipped (typical corner only)
CELL_VERILOG := $(sort $(wildcard $(CELL_VERILOG_DIR)/*RVT*.v)) $(CELL_VERILOG_DIR)/empty.v

NETLIST := $(BUILD)/netlist/ndb_top_gates.v
FUNCTION_NETLIST := $(BUILD)/netlist/ndb_top_gates_functions.v
PYTHON ?= python3

TB_DIR := $(ROOT)/dv/tb
MODEL_DIR := $(ROOT)/dv/model
GATES_DIR := $(ROOT)/dv/gates
PACKAGES := $(ROOT)/rtl/pkg/ndb_pkg.sv $(ROOT)/rtl/pkg/ndb_regmap_pkg.sv
RAM_MODEL := $(ROOT)/dv/models/fakeram7_256x256.sv $(ROOT)/dv/models/fakeregfile_128x64.sv
TB := $(TB_DIR)/ndb_tb_if.sv $(TB_DIR)/ndb_tb_pkg.sv $(TB_DIR)/ndb_tb_protocol.sv \
      $(TB_DIR)/ndb_tb_top.sv
TB_CLASSES := $(filter-out $(TB),$(wildcard $(TB_DIR)/*.sv))
CSRC := $(MODEL_DIR)/ndb_model.c $(MODEL_DIR)/ndb_dpi.c $(MODEL_DIR)/ndb_scene.c \
        $(MODEL_DIR)/ndb_cal_model.c $(MODEL_DIR)/ndb_engine_model.c $(MODEL_DIR)/ndb_dpi_adapt.c
COBJ := $(patsubst $(MODEL_DIR)/%.c,$(BUILD)/cobj/%.o,$(CSRC))
CFLAGS_MODEL := -std=c99 -O2 -Wall -I$(MODEL_DIR)

SIZE_DEFINES := -DNDB_GATES -DNDB_GATES_NUM_ELEM=$(NUM_ELEM) -DNDB_GATES_NUM_BEAM=$(NUM_BEAM) \
                -DNDB_GATES_CAP_ROWS=$(CAP_ROWS)
SIM := $(BUILD)/tb/Vndb_tb_top
VFLAGS := --binary --timing --assert -O1 -j $(JOBS) --x-assign unique --x-initial unique \
          --timescale 1ps/1ps --top-module ndb_tb_top -Mdir $(BUILD)/tb/obj -o $(SIM) \
          -I$(TB_DIR) -Wno-fatal -Wno-lint -Wno-style -LDFLAGS -lm \
          -GNumElem=$(NUM_ELEM) -GNumBeam=$(NUM_BEAM) $(SIZE_DEFINES) \
          -MAKEFLAGS OPT_FAST=-O0

RESET_SIM := $(BUILD)/reset/ndb_gates_reset_tb.vvp

.PHONY: gates netlist tb-run reset-run cell-models clean

# The checks run one after the other, because each build can take several
# GB, and the target fails if either one did not print PASS
gates:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/tb.result $(BUILD)/reset.result
	@echo "$(REVISION)" > $(BUILD)/revision
	@$(MAKE) --no-print-directory netlist || true
	@$(MAKE) --no-print-directory reset-run || true
	@$(MAKE) --no-print-directory tb-run || true
	@status=0; \
	for check in tb reset; do \
	  line=$$(grep -E '^(PASS|FAIL) ' $(BUILD)/$$check.result 2>/dev/null | tail -n 1 || true); \
	  if [ -z "$$line" ]; then line="FAIL gates-$$check (no result, see the log above)"; fi; \
	  echo "$$line, revision $$(cat $(BUILD)/revision)"; \
	  case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

netlist: $(NETLIST)

cell-models:
	@for file in $(CELL_VERILOG); do \
	  test -f $$file || { echo "gates: cell model $$file not found" >&2; exit 1; }; \
	done
	@ls $(CELL_VERILOG_DIR)/*RVT*.v > /dev/null 2>&1 || \
	  { echo "gates: no RVT cell models in $(CELL_VERILOG_DIR)" >&2; exit 1; }

$(BUILD)/lib/%_RVT_SS.lib:
	@mkdir -p $(@D)
	@group=$$(echo $* | sed -e 's/asap7sc7p5t_//'); \
	packed=$$(ls $(NLDM)/asap7sc7p5t_$${group}_RVT_SS_nldm_*.lib.gz | head -n 1); \
	zcat "$$packed" > $@.tmp && mv $@.tmp $@

$(NETLIST): $(CELL_LIBS) $(ROOT)/syn/gates.tcl $(shell sed -e 's|^|$(ROOT)/|' $(ROOT)/rtl/ndb.f)
	@mkdir -p $(@D)
	@for tool in $(YOSYS); do command -v $$tool > /dev/null || { echo "gates: $$tool not found" >&2; exit 1; }; done
	cd $(ROOT) && TMPDIR=/tmp \
	  GATES_FILELIST=rtl/ndb.f \
	  GATES_PARAMS="NumElem=$(NUM_ELEM) NumBeam=$(NUM_BEAM)" \
	  GATES_OUT=$(@D) \
	  GATES_CELL_LIBS="$(CELL_LIBS) $(DFF_LIB)" \
	  GATES_DFF_LIB=$(DFF_LIB) \
	  GATES_MACRO_LIBS="$(MACRO_LIB)" \
	  GATES_EXTRA_MAP=$(FLOW_HOME)/platforms/common/lcu_kogge_stone.v \
	  /usr/bin/time -f '%e s, %M kB' -o $(@D)/gates.time \
	  $(YOSYS) -q -l $(@D)/gates.log -c syn/gates.tcl

# Top testbench against the netlist, checked by the C reference model
$(BUILD)/cobj/%.o: $(MODEL_DIR)/%.c
	@mkdir -p $(@D)
	$(CC) $(CFLAGS_MODEL) -c $< -o $@

# Verilator runs the platform's cell models, but it spends tens of kB on
# every cell instance, so the netlist is handed to it with each cell written
# as its Liberty function instead. Each combinational function is proved equal
# to its Liberty view first. The netlist ends up in one large C++ file, which
# is compiled without optimization to keep the build to minutes.
$(FUNCTION_NETLIST): $(NETLIST) $(CELL_LIBS) $(ROOT)/scripts/gates_compact.py
	$(PYTHON) $(ROOT)/scripts/gates_compact.py $(NETLIST) $@.tmp $(CELL_LIBS) $(DFF_LIB) \
	  --cells $(@D)/cell_check.v
	cd $(ROOT) && TMPDIR=/tmp $(YOSYS) -q -l $(@D)/cell_check.log -s $(@D)/cell_check.ys > /dev/null
	@mv $@.tmp $@

$(SIM): $(FUNCTION_NETLIST) $(GATES_DIR)/ndb_top_wrapper.sv $(RAM_MODEL) $(TB) $(TB_CLASSES) \
        $(COBJ)
	@mkdir -p $(@D)
	@rm -f $@
	cd $(ROOT) && /usr/bin/time -f '%e s, %M kB' -o $(BUILD)/tb/build.time \
	  $(VERILATOR) $(VFLAGS) $(PACKAGES) $(RAM_MODEL) $(FUNCTION_NETLIST) \
	  $(GATES_DIR)/ndb_top_wrapper.sv $(TB) $(COBJ) > $(BUILD)/tb/build.log 2>&1 || \
	  { tail -n 30 $(BUILD)/tb/build.log; exit 1; }

tb-run:
	@mkdir -p $(BUILD)
	@echo "FAIL gates-tb $(GATE_TEST) (did not finish)" > $(BUILD)/tb.result
	$(MAKE) --no-print-directory $(SIM)
	status=0; cd $(BUILD)/tb && /usr/bin/time -f '%e s, %M kB' -o $(BUILD)/tb/run.time \
	  timeout $(GATE_TIMEOUT) $(SIM) +TEST=$(GATE_TEST) +SEED=$(GATE_SEED) \
	  +UC2_CLOCKS=$(GATE_CLOCKS) +verilator+rand+reset+2 +verilator+seed+$(GATE_SEED) \
	  > $(BUILD)/tb/$(GATE_TEST).log 2>&1 || status=$$?; \
	  echo "simulator exit $$status" >> $(BUILD)/tb/$(GATE_TEST).log
	@if grep -q "^TEST $(GATE_TEST) PASSED$$" $(BUILD)/tb/$(GATE_TEST).log && \
	  grep -q "^simulator exit 0$$" $(BUILD)/tb/$(GATE_TEST).log; then \
	  echo "PASS gates-tb $(GATE_TEST) +UC2_CLOCKS=$(GATE_CLOCKS)" > $(BUILD)/tb.result; \
	else \
	  echo "FAIL gates-tb $(GATE_TEST) +UC2_CLOCKS=$(GATE_CLOCKS)" > $(BUILD)/tb.result; \
	  grep -E "ERROR|Error|TEST |simulator exit" $(BUILD)/tb/$(GATE_TEST).log | head -6; \
	fi
	@cat $(BUILD)/tb.result

# Netlist in Icarus on the platform's cell models, out of reset from X
$(RESET_SIM): $(NETLIST) $(GATES_DIR)/ndb_top_wrapper.sv $(GATES_DIR)/ndb_gates_reset_tb.sv \
              $(RAM_MODEL)
	@$(MAKE) --no-print-directory cell-models
	@mkdir -p $(@D)
	@command -v $(IVERILOG) > /dev/null || { echo "gates: $(IVERILOG) not found" >&2; exit 1; }
	/usr/bin/time -f '%e s, %M kB' -o $(@D)/build.time \
	  $(IVERILOG) -g2012 $(SIZE_DEFINES) -s ndb_gates_reset_tb -o $@ \
	  $(GATES_DIR)/ndb_gates_reset_tb.sv $(GATES_DIR)/ndb_top_wrapper.sv $(RAM_MODEL) \
	  $(CELL_VERILOG) $(NETLIST) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

reset-run:
	@mkdir -p $(BUILD)
	@echo "FAIL gates-reset (did not finish)" > $(BUILD)/reset.result
	$(MAKE) --no-print-directory $(RESET_SIM)
	cd $(BUILD)/reset && /usr/bin/time -f '%e s, %M kB' -o $(BUILD)/reset/run.time \
	  timeout $(GATE_TIMEOUT) $(VVP) -n $(RESET_SIM) > $(BUILD)/reset/reset.log 2>&1 || true
	@grep -E '^(PASS|FAIL) ' $(BUILD)/reset/reset.log | tail -n 1 > $(BUILD)/reset.result.new || true
	@if [ -s $(BUILD)/reset.result.new ]; then mv $(BUILD)/reset.result.new $(BUILD)/reset.result; \
	else rm -f $(BUILD)/reset.result.new; fi
	@grep -E '^(  |PASS|FAIL)' $(BUILD)/reset/reset.log | head -40 || true
	@cat $(BUILD)/reset.result

clean:
	rm -rf $(BUILD)
