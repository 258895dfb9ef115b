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
# Setup and hold are both checked, and both repaired, at the slow (WC) and
# the fast (BC) corner. repair_timing, which the flow runs after clock tree
# synthesis (cts.tcl) and after global routing (global_route.tcl), takes each
# endpoint's worst slack over every corner (OpenSTA's vertexSlack over all
# path analysis points, in the resizer's RepairHold::findHoldViolations), so
# it repairs hold at BC as well as at WC, and keeps a setup check at both
# corners on every hold buffer. WC is the first corner and so the command
# corner: the resizer takes its estimates of buffer delays from it, but not
# the endpoints it repairs. corner_slack.tcl prints each corner's worst slack
# after both repairs, beside the repair's own lines in the log.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export POST_CTS_TCL = $(NDB_ROOT)/syn/pnr/corner_slack.tcl
export POST_GLOBAL_ROUTE_TCL = $(NDB_ROOT)/syn/pnr/corner_slack.tcl

# Hold margin
# The clock uncertainty of ndb_pnr.sdc (20 ps for hold) is already in the
# slack that the repair sees at both corners. The margin is on top of it: the
# last hold repair works on global-route parasitics, and nothing repairs hold
# after the detailed route, whose extracted parasitics shift short paths by
# several ps. Without a margin the cascade's flops into the register-file
# macro inputs missed hold at BC by 12 ps. 20 ps covers that shift and is as
# large as the BC hold uncertainty. A margin of 50 ps (before the SDC had any
# uncertainty) stopped the cascade run in clock tree synthesis, where the
# resizer reached its buffer limit.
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
