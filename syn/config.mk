export PLATFORM = asap7
export DESIGN_NAME = ddb_hub
export DESIGN_NICKNAME = ddb_hub

DDB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# the full build by default; DDB_SIZE=pnr selects 64 groups and 16 members
DDB_SIZE ?= full
ifeq ($(DDB_SIZE),pnr)
export VERILOG_DEFINES = -D DDB_ASAP7 -D DDB_SIZE_PNR
DDB_RAM = fakeram7_64x256
else
export VERILOG_DEFINES = -D DDB_ASAP7
DDB_RAM = fakeram7_256x256
endif

export VERILOG_FILES = $(addprefix $(DDB_ROOT)/,$(shell grep -v '^\s*\(#\|$$\)' $(DDB_ROOT)/rtl/ddb_hub.f))
export VERILOG_INCLUDE_DIRS = $(DDB_ROOT)/rtl
export SDC_FILE = $(DDB_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/$(DDB_RAM).lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/$(DDB_RAM).lib
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
