# OpenROAD flow configuration for Popayan-BB on ASAP7
#
# The design, its sizes and the work area are set by syn/synth.mk on the
# command line: DESIGN_NAME (ppy_top or one unit module), PPY_NUM_CHANNELS,
# PPY_NUM_LANES and PPY_SOURCE_LIST.

PPY_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PPY_RTL_DIR := $(abspath $(PPY_SYN_DIR)/../rtl)

export PLATFORM = asap7
export DESIGN_NAME ?= ppy_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

PPY_NUM_CHANNELS ?= 48
PPY_NUM_LANES ?= 512

# Sources of a file list, with nested -F lists read relative to their own list
ppy_list_path = $(abspath $(if $(filter /%,$(2)),$(2),$(dir $(1))$(2)))
ppy_list_files = $(foreach entry,$(shell sed -e 's|//.*||' -e 's|^[[:space:]]*-F[[:space:]]*|-F:|' $(1)),$(if $(filter -F:%,$(entry)),$(call ppy_list_files,$(call ppy_list_path,$(1),$(patsubst -F:%,%,$(entry)))),$(call ppy_list_path,$(1),$(entry))))

PPY_SOURCE_LIST ?= $(PPY_RTL_DIR)/ppy_src.f
export VERILOG_FILES := $(call ppy_list_files,$(PPY_SOURCE_LIST))
export VERILOG_TOP_PARAMS = NUM_CHANNELS $(PPY_NUM_CHANNELS) NUM_LANES $(PPY_NUM_LANES)
export SDC_FILE = $(PPY_SYN_DIR)/constraints.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(PPY_SYN_DIR)/keep_units.tcl
export ABC_CLOCK_PERIOD_IN_PS = 2444
export ADDER_MAP_FILE :=

# RAM macros that ppy_ram_1p and ppy_ram_1r1w may instantiate
PPY_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
	fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
	fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
	fakeram_64x22 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(PPY_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PPY_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis and timing, fast corner added for hold after layout
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout
#
# At 40% utilization, 0.55 placement density and 2 um macro halos the whole
# top at the layout size left global routing with overflow in small hot
# spots, so the cells are spread thinner and the macros kept further apart.
export CORE_UTILIZATION ?= 30
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.40
export MACRO_PLACE_HALO = 4 4
export IO_CONSTRAINTS = $(PPY_SYN_DIR)/io_pins.tcl
export PRE_IO_PLACEMENT_TCL = $(PPY_SYN_DIR)/io_pins.tcl

# Clock tree and timing repair
#
# The clock tree is built with the flow's defaults. Setup and hold are
# repaired after it by cts_repair.tcl instead of the flow's own pass.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(PPY_SYN_DIR)/cts_repair.tcl
