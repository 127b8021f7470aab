# Stock flow setup for vrx_top on asap7
VRX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = vrx_top
export DESIGN_NICKNAME = vrx

export VERILOG_FILES = $(addprefix $(VRX_ROOT)/,$(shell sed -n 's|^\(rtl/.*\.v\)$$|\1|p' $(VRX_ROOT)/rtl/vrx.f))
export VERILOG_INCLUDE_DIRS = $(VRX_ROOT)/rtl
export VERILOG_DEFINES = -D VRX_ASAP7_MACROS
export VERILOG_TOP_PARAMS = NUM_CHANNELS 8 MAX_SF 12
export SDC_FILE = $(VRX_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Every macro the RAM wrappers can pick, since smaller builds pick other sizes
VRX_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_256x34 fakeram7_256x32 \
  fakeram7_128x64 fakeram7_64x256 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(VRX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(VRX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# Layout, used by make pnr only
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export TNS_END_PERCENT = 100
# Hold is repaired before detailed route, whose parasitics then take up to a
# picosecond from some macro data inputs at BC, so the repair aims 20 ps high
export HOLD_SLACK_MARGIN = 20
# The hold repair may insert buffers up to half the instance count (see the script)
export PRE_CTS_TCL = $(VRX_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(VRX_ROOT)/syn/pnr_repair.tcl
