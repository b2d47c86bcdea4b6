# =============================================================================
# config.mk : OpenROAD flow settings for the switch core on ASAP7
# =============================================================================

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(patsubst %/,%,$(dir $(SYN_DIR)))

# ============================================================================
# Design
# ============================================================================

export BUILD              ?= zone
export DESIGN_NAME        ?= sdr_switch_$(BUILD)
export PLATFORM            = asap7

export VERILOG_FILES      := $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/sdr_$(BUILD).f)) \
                             $(SYN_DIR)/sdr_layout_pkg.sv
export VERILOG_DEFINES     = -DSYNTHESIS
export SDC_FILE            = $(SYN_DIR)/constraint.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_HIERARCHICAL  = 1

# Yosys' generic abc pass is skipped, as it can turn adders into ripple
# chains. The flow's own abc step still maps against the Liberty.
export SYNTH_ARGS          = -noabc

# An empty adder map keeps the flow from rebuilding adders out of the
# platform's full-adder cells, which gives ripple chains.
export ADDER_MAP_FILE     :=

# ============================================================================
# RAM macros
# ============================================================================

MACROS                     = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 \
                             fakeregfile_64x64
export ADDITIONAL_LEFS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# ============================================================================
# Corners
# ============================================================================

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan
# ============================================================================

export CORE_UTILIZATION    = 40

# ============================================================================
# Pin placement
# ============================================================================

# A unit laid out alone brings its whole interface to the die edge, and
# several units have about 6,000 port bits on a die sized for their cells.
# Pins may sit on every routing track instead of every second one, which
# doubles the positions on the edge.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
