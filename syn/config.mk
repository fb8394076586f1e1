# OpenROAD-flow-scripts design configuration for icn_switch on ASAP7

# Source tree
# ICN_ROOT is the copy of the repository that the flow reads, so edits made during a run
# do not reach it. ICN_CONFIG selects the full-size build (full) or the layout build (layout).
icn_syn_dir   := $(dir $(lastword $(MAKEFILE_LIST)))
ICN_ROOT      ?= $(abspath $(icn_syn_dir)/..)
ICN_CONFIG    ?= full
ICN_FILE_LIST ?= $(ICN_ROOT)/rtl/icn_switch.f

icn_list_words := $(shell sed -e 's://.*::' -e 's:\#.*::' $(ICN_FILE_LIST))

export PLATFORM    = asap7
export DESIGN_NAME = icn_switch
export DESIGN_NICKNAME = icn_switch_$(ICN_CONFIG)

export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(addprefix $(ICN_ROOT)/,$(filter-out +%,$(icn_list_words)))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(ICN_ROOT)/%,$(filter +incdir+%,$(icn_list_words)))
export SDC_FILE             = $(ICN_ROOT)/syn/constraint.sdc

# The layout build's ports and table sizes are listed in syn/layout_params, which lint and
# elaboration read as well.
ifeq ($(ICN_CONFIG),layout)
export VERILOG_TOP_PARAMS = $(shell sed -e 's:\#.*::' $(ICN_ROOT)/syn/layout_params)
endif

# Synthesis
# A flat run of the full-size design did not finish its ABC mapping in two hours, so we
# keep every module above SYNTH_MINIMUM_KEEP_SIZE (NAND2 equivalents) as its own netlist
# module and map each one once. The port units, schedulers, writers and readers are all
# above it, and the small cells inside them are flattened into their parent.
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
export ADDER_MAP_FILE :=
export SYNTH_MEMORY_MAX_BITS = 4096

# RAM macros
# The wrappers in rtl/common instantiate these by name. Their Verilog models under
# rtl/macros are for simulation only and never reach the file list.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Corners
# Timing is signed off at the slow corner, and hold is also checked at the fast one.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The macros set the die size rather than the standard cells.
export DIE_AREA         = 0 0 570 570
export CORE_AREA        = 5 5 565 565
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY    = 0.60

# Repair buffers can land in the narrow channels between macros, which have no rows, and
# the nearest row may be past the default reach of detailed placement.
export DETAIL_PLACEMENT_ARGS = -max_displacement {40 30}

export NUM_CORES ?= $(shell nproc)
export TMPDIR    ?= /tmp
