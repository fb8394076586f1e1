# OpenROAD-flow-scripts design configuration for icn_switch on ASAP7

# Source tree
# ICN_ROOT is the copy of the repository that the flow reads, so edits made during a run
# do not reach it. ICN_CONFIG selects the full-size build (full) or the layout build (layout).
icn_syn_dir   := $(dir $(lastword $(MAKEFILE_LIST)))
ICN_ROOT      ?= $(abspath $(icn_syn_dir)/..)
ICN_CONFIG    ?= full
ICN_FILE_LIST ?= $(ICN_ROOT)/rtl/icn_switch.f

icn_list_words := $(shell sed -e 's://.*::' -e 's:\#.*::' $(ICN_FILE_LIST))

# ICN_UNIT names a line of syn/layout_units: that unit alone is laid out, with the parameters
# its instance has in the layout build.
ifneq ($(ICN_UNIT),)
icn_unit_line := $(shell awk -v unit=$(ICN_UNIT) '$$1 == unit' $(ICN_ROOT)/syn/layout_units)
ifeq ($(icn_unit_line),)
$(error unit $(ICN_UNIT) is not listed in syn/layout_units)
endif
icn_design := $(word 2,$(icn_unit_line))
icn_nick   := icn_$(ICN_UNIT)
else
icn_design := icn_switch
icn_nick   := icn_switch_$(ICN_CONFIG)
endif

export PLATFORM    = asap7
export DESIGN_NAME = $(icn_design)
export DESIGN_NICKNAME = $(icn_nick)

export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(addprefix $(ICN_ROOT)/,$(filter-out +%,$(icn_list_words)))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(ICN_ROOT)/%,$(filter +incdir+%,$(icn_list_words)))
export SDC_FILE             = $(ICN_ROOT)/syn/constraint.sdc

# The layout build's ports and table sizes are listed in syn/layout_params, which lint and
# elaboration read as well. A unit takes its own parameters from syn/layout_units, where a
# value naming a layout parameter is replaced by that parameter's value, and one naming a
# parameter that the layout build leaves at full size is dropped.
ifneq ($(ICN_UNIT),)
export VERILOG_TOP_PARAMS = $(shell awk -v unit=$(ICN_UNIT) ' \
    FNR == NR { sub(/\#.*/, ""); if (NF == 2) size[$$1] = $$2; next } \
    $$1 == unit { for (i = 4; i <= NF; i++) { split($$i, pair, "="); value = pair[2]; \
        if (value in size) value = size[value]; else if (value ~ /^[A-Z_]+$$/) continue; \
        printf "%s %s ", pair[1], value } }' \
    $(ICN_ROOT)/syn/layout_params $(ICN_ROOT)/syn/layout_units)
else ifeq ($(ICN_CONFIG),layout)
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
# The switch's macros set its die size rather than the standard cells. A unit's core is sized
# from its cells and macros at the utilization its line of syn/layout_units gives.
ifneq ($(ICN_UNIT),)
export CORE_UTILIZATION = $(word 3,$(icn_unit_line))
export CORE_MARGIN      = 2
# Units have thousands of ports on a small die, so pins may sit on every track.
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
# The core clock pin sits over the middle of the core (see syn/clock_pin.tcl).
export PRE_IO_PLACEMENT_TCL = $(ICN_ROOT)/syn/clock_pin.tcl
# Sink clusters of at most 40 um, and over 400 of them are clustered again (at 160 um), because
# with the stock clusters the nets into the leaf buffers of icn_bqm had up to 300 ps of wire delay.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -sink_clustering_levels 2 \
                  -sink_clustering_max_diameter 40
else
export DIE_AREA         = 0 0 570 570
export CORE_AREA        = 5 5 565 565
endif
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY    = 0.60

# Repair buffers can land in the narrow channels between macros, which have no rows, and
# the nearest row may be past the default reach of detailed placement.
export DETAIL_PLACEMENT_ARGS = -max_displacement {40 30}

# Hold repair after clock tree synthesis and after global routing may use more buffers than the
# stock budget (see syn/repair_buffers.tcl).
export PRE_CTS_TCL          = $(ICN_ROOT)/syn/repair_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ICN_ROOT)/syn/repair_buffers.tcl

# Routed nets and per-corner slack for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(ICN_ROOT)/syn/layout_summary.tcl

export NUM_CORES ?= $(shell nproc)
export TMPDIR    ?= /tmp
