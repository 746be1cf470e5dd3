# DDB_TOP selects a unit to lay out on its own, for example ddb_result_table
DDB_TOP ?= ddb_hub
export PLATFORM = asap7
export DESIGN_NAME = $(DDB_TOP)
export DESIGN_NICKNAME = $(DDB_TOP)

DDB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# full build by default, DDB_SIZE=pnr selects 64 groups and 16 members
# the pnr build keeps its 32x64 result and fold table in flops
DDB_SIZE ?= full
ifeq ($(DDB_SIZE),pnr)
export VERILOG_DEFINES = -D DDB_ASAP7 -D DDB_SIZE_PNR
DDB_MACROS = fakeram7_64x256
else
export VERILOG_DEFINES = -D DDB_ASAP7
DDB_MACROS = fakeram7_256x256 fakeregfile_128x64
endif

# Variables that run a shell are expanded once (:=). An exported recursive one is run again
# for every shell the flow's make starts, which cost each call of the flow half a minute.
export VERILOG_FILES := $(addprefix $(DDB_ROOT)/,$(shell grep -v '^\s*\(#\|$$\)' $(DDB_ROOT)/rtl/ddb_hub.f))
export VERILOG_INCLUDE_DIRS = $(DDB_ROOT)/rtl
export SDC_FILE = $(DDB_ROOT)/syn/constraints.sdc

# Yosys's own front end reads only part of SystemVerilog, so slang reads the RTL
export SYNTH_HDL_FRONTEND = slang
# the generic abc pass of synth is skipped because the flow maps with abc after dfflibmap anyway
export SYNTH_ARGS = -noabc
# Placement starts from the flat netlist, which the platform's default gives. make synth
# runs a second synthesis with SYNTH_HIERARCHICAL=1 on the command line to count cells per
# unit, and the keep size below applies to that run only. It keeps every unit larger than
# a clock gate, so the clock gate wrappers fold into their unit.
export SYNTH_HIERARCHICAL ?= 0
export SYNTH_MINIMUM_KEEP_SIZE = 50
# adders are left to abc in simple gates rather than mapped to the platform's full-adder cell,
# so that abc can restructure and size the carry paths
export ADDER_MAP_FILE :=

# The macros are not in the platform's lists. Each has one Liberty file, used at both corners.
export ADDITIONAL_LEFS = $(foreach macro,$(DDB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DDB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# The fake macros have no layout. The platform allows this for fakeram only, and fake.*
# covers the register file as well.
export GDS_ALLOW_EMPTY = fake.*

# The platform times at its fast corner (BC) by default. Setup is signed off at the slow
# corner, and both corners are analysed, each with the macros' Liberty added to its cells.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ddb_clock_gate instantiates ICGx1_ASAP7_75t_R, which the platform lists as do-not-use.
# The list is restated here without ICG* and held with override, because the platform
# config.mk is read after this file and would otherwise put ICG* back.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF*

# The platform sets no utilization. 45 % leaves room for repair buffers, and the 33.6 um tall
# register file needs a larger core than its unit alone would get.
ifeq ($(DDB_TOP),ddb_result_table)
DDB_UTILIZATION = 20
else ifeq ($(DDB_TOP),ddb_arrival_port)
DDB_UTILIZATION = 35
else
DDB_UTILIZATION = 45
endif

# The arrival port alone ran 100 minutes in detailed routing, although global routing finds no
# layer more than a third used. The pin placer packs 115 of its pins at the minimum spacing into
# the first 12 um of one edge, and hold and repair buffers bring 5 um squares of a 45 % core to
# over 90 % cell density, which leaves the router little room in those spots. Its pins are
# spread to four tracks and its core leaves more room.
ifeq ($(DDB_TOP),ddb_arrival_port)
export PLACE_PINS_ARGS = -min_distance 4 -min_distance_in_tracks
endif

# With the full buffer list, clock-tree synthesis drives the 16 member clock gates of the
# arrival port through a cluster of BUFx16f and BUFx24 cells that brings one 5 um square to
# 98 % cell density. Its tree is built from smaller buffers, which spread the same load over
# more, narrower cells.
ifeq ($(DDB_TOP),ddb_arrival_port)
export CTS_BUF_LIST = BUFx4_ASAP7_75t_R BUFx6f_ASAP7_75t_R BUFx8_ASAP7_75t_R
endif

# Some units alone have more pins than the edge of a core at that utilization can take. Each
# of these gets a square core instead, with a side in um that keeps its pins to less than half
# of the M4 and M5 slots at the pin placer's spacing of two 48 nm tracks (side above pins / 20).
# The release fan-out gets more than that, because its hold repair after clock-tree synthesis
# reached its buffer limit on a 45 % core.
# The reset synchronizer and the failover unit are a few cells, too few rows for the power grid
# and the hold buffers, so they get a 10 um core.
DDB_CORE_SIDE_ddb_reset_sync = 10
DDB_CORE_SIDE_ddb_failover = 10
DDB_CORE_SIDE_ddb_reconfig = 36
DDB_CORE_SIDE_ddb_event_sched = 56
DDB_CORE_SIDE_ddb_release_fanout = 36
DDB_CORE_SIDE = $(DDB_CORE_SIDE_$(DDB_TOP))
ifeq ($(DDB_CORE_SIDE),)
export CORE_UTILIZATION = $(DDB_UTILIZATION)
else
export CORE_AREA := 1 1 $(shell echo $$(($(DDB_CORE_SIDE) + 1))) $(shell echo $$(($(DDB_CORE_SIDE) + 1)))
export DIE_AREA := 0 0 $(shell echo $$(($(DDB_CORE_SIDE) + 2))) $(shell echo $$(($(DDB_CORE_SIDE) + 2)))
endif

# Hold is repaired to a 10 ps margin, because with no margin the report after repair found
# the worst input-port hold paths a few tens of femtoseconds short.
export HOLD_SLACK_MARGIN = 10

# below the platform's 0.60, to leave room for the buffers of timing and hold repair
export PLACE_DENSITY = 0.55

# The group table is placed by hand at the lower left of the core, pins facing the core.
# Every macro keeps a 2 um halo for its pin escape instead of the platform's 10 um, which
# would take several percent of the core of the pnr build.
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(DDB_ROOT)/syn/macro_place.tcl

# the flow's final report gives slack over all corners only, so a hook adds each corner's
# worst slack and the count of unrouted nets (6_corners.rpt) for make pnr
export POST_FINAL_REPORT_TCL = $(DDB_ROOT)/syn/final_corners.tcl
