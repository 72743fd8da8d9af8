# =============================================================================
# config.mk
# OpenROAD flow configuration on ASAP7
# =============================================================================

SNZ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# -----------------------------------------------------------------------------
# Design and sources
# -----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME    ?= snz_d2d_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# Source list: paths relative to the repository root, one per line
SNZ_FILE_LIST ?= $(SNZ_ROOT)/rtl/snz_d2d.f
export VERILOG_FILES = $(addprefix $(SNZ_ROOT)/, \
                         $(shell sed -e 's://.*$$::' -e '/^\s*$$/d' $(SNZ_FILE_LIST)))
export SDC_FILE      = $(SNZ_ROOT)/syn/constraint.sdc

# Top parameters as "NAME VALUE" pairs (SMALL 0 for the large build)
export VERILOG_TOP_PARAMS ?=

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# SRAM macros behind snz_ram_1p and snz_ram_2p
# -----------------------------------------------------------------------------
SNZ_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 \
             fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(SNZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SNZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Repair keeps 20 ps of hold slack at the fast corner before routing, because
# the routed parasitics can take back a few picoseconds.
export HOLD_SLACK_MARGIN    ?= 20
export POST_FINAL_REPORT_TCL = $(SNZ_ROOT)/syn/pnr_report.tcl
