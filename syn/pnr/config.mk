# Narmada-DBF layout, one unit per run (ASAP7)
#
# Set on the make command line:
#   NDB_UNIT    unit name; the top module is its layout wrapper
#               ndb_pnr_$(NDB_UNIT) in syn/pnr/ndb_pnr_wrap.sv
#   NDB_PARAMS  reduced parameters as name value pairs, "NumElem 2 NumBeam 1"

NDB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NICKNAME = $(NDB_UNIT)
export DESIGN_NAME = ndb_pnr_$(NDB_UNIT)

# Sources
export VERILOG_FILES = $(addprefix $(NDB_ROOT)/,$(filter rtl/%,$(shell cat $(NDB_ROOT)/rtl/ndb.f))) \
  $(NDB_ROOT)/syn/pnr/ndb_pnr_wrap.sv
export VERILOG_TOP_PARAMS = $(NDB_PARAMS)
export SDC_FILE = $(NDB_ROOT)/syn/pnr/ndb_pnr.sdc

# Front end
# The wrapper instantiates the unit's interfaces at the reduced parameters
# and brings their signals out as plain ports, so the die edge holds only
# the port bits that the reduced unit has.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Adders left to Yosys
export ADDER_MAP_FILE =

# Corners
# Setup and hold are both checked at the slow and the fast corner. Repair runs
# against the slow corner.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired at the slow corner only, so it keeps a margin there for the
# fast corner. Without one the cascade's flops into the register-file macro
# inputs missed hold at BC by 12 ps. A margin of 50 ps stopped the cascade run
# in clock tree synthesis, where the resizer reached its buffer limit.
export HOLD_SLACK_MARGIN = 20

# RAM macros
# RAMs above 4,096 bits are tiled from these macros by ndb_ram_sp and
# ndb_ram_2p. They have no layout view, only an abstract, so the final GDS
# merge must let them be empty.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Slack per corner and unrouted nets for the results
export POST_FINAL_REPORT_TCL = $(NDB_ROOT)/syn/pnr/extra_reports.tcl
