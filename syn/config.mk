# one config for every unit: make pnr UNIT=<module> [UNIT_F=<file list>]
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= gal_sort
export DESIGN_NICKNAME = $(DESIGN_NAME)
export UNIT_F ?= $(SYN_DIR)../rtl/gal.f
export VERILOG_FILES = $(SYN_DIR)../rtl/gal_pkg.sv $(shell $(SYN_DIR)files.sh $(SYN_DIR)../rtl/common/common.f) \
  $(filter-out %/gal_pkg.sv %/common/%,$(shell $(SYN_DIR)files.sh $(UNIT_F)))
export VERILOG_DEFINES = -D GAL_ASAP7_MACROS

# units past 40,000 cells are laid out at their layout build of gal_pkg. make synth takes the
# build named by LAYOUT_BUILD, full size unless given
include $(SYN_DIR)builds.mk
ifeq ($(GAL_LAYOUT),1)
LAYOUT_BUILD ?= $(LAYOUT_BUILD_$(DESIGN_NAME))
endif
BUILD_DEFINES ?= $(BUILD_DEFINES_$(LAYOUT_BUILD))
export VERILOG_DEFINES += $(addprefix -D ,$(BUILD_DEFINES))

export SDC_FILE = $(SYN_DIR)constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export ADDER_MAP_FILE :=
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The reliability tables of gal_cons_rank (the walk's position and index tables of 20,480 bits
# each, and the pass table of 10,240 bits) and the CRC column tables (6,144 bits each) are
# constant tables that map to logic. Every RAM above 4,096 bits goes to a macro through the
# RAM wrapper, so the limit is raised to the largest table only.
export SYNTH_MEMORY_MAX_BITS = 20480

# The front end gives every instance its own module, so abc would map gal_node's per-path
# modules once for each of the eight paths. They take nothing from the path index, and the
# script folds them into the copy of path 0 before synthesis.
export SYNTH_CANONICALIZE_TCL = $(SYN_DIR)share_paths.tcl

# gal_sort carries 582 ports and a compare of every pair of its 32 metrics
ifeq ($(DESIGN_NAME),gal_sort)
# the core is sized close to the placement density so that the cells fill it. At 30% and 0.50
# the placer left a 47 um square corner and the top row empty, and the nets from the pins along
# them crossed it. 582 pins need about 60 um of edge, so the pins set no lower bound on the die
export CORE_UTILIZATION ?= 50
endif

# gal_cons at two list engines carries 6,246 ports, most of them the four pairs' interleaver
# tables for gal_crc. At 45% its die edge holds only 5,072 pin positions, so the core is sized
# for its pins
ifeq ($(DESIGN_NAME),gal_cons)
export CORE_UTILIZATION ?= 28
endif

# gal_cons_pi drives the four pairs' interleaver tables out on 5,262 ports, which need about
# 505 um of die perimeter against its 2,700 um2 of cells
ifeq ($(DESIGN_NAME),gal_cons_pi)
export CORE_UTILIZATION ?= 16
endif

export CORE_UTILIZATION ?= 45
export PLACE_DENSITY ?= 0.60
export HOLD_SLACK_MARGIN ?= 20

# macros behind the RAM wrappers; a unit names the ones its memories map to
GAL_MACROS ?= fakeregfile_128x64 fakeram7_256x32 fakeram7_128x64
export ADDITIONAL_LEFS = $(foreach m,$(GAL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GAL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
