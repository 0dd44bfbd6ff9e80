# =============================================================================
# config.mk : OpenROAD flow setup for the block and its units
# =============================================================================

SAW_ROOT  ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
SAW_TOP   ?= saw_top
SAW_BUILD ?= default

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
export PLATFORM        = asap7
export DESIGN_NAME     = $(SAW_TOP)
export DESIGN_NICKNAME = $(SAW_TOP)
export FLOW_VARIANT    = $(SAW_BUILD)

# Sources come from the shipped file list, and the build parameters from the
# list of the chosen build. SAW_ASAP7_MACROS selects the macro views of the
# RAM wrapper.
#
# A reduced build serves layout only. It reads the default list and sets
# parameters of the top module alone, so the unit keeps its own RTL. In lag1
# the MAC array builds one of its 16 lag rows.
SAW_TOP_PARAMS_lag1 := LAG_ROWS 1

SAW_LIST_BUILD := $(if $(SAW_TOP_PARAMS_$(SAW_BUILD)),default,$(SAW_BUILD))
SAW_SOURCES    := $(shell grep -v -e '^[+-]' -e '^[[:space:]]*$$' $(SAW_ROOT)/rtl/saw_files.f)
SAW_DEFINES    := $(shell sed -n 's/^+define+/-D/p' $(SAW_ROOT)/rtl/saw_$(SAW_LIST_BUILD).f)

export VERILOG_FILES      = $(addprefix $(SAW_ROOT)/,$(SAW_SOURCES))
export VERILOG_DEFINES    = $(SAW_DEFINES) -DSAW_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(SAW_TOP_PARAMS_$(SAW_BUILD))
export SDC_FILE           = $(SAW_ROOT)/syn/constraint.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# The correlator, the cache and the lookup of the cache, which is laid out on
# its own, are mapped with the ABC area script to bound the run time of ABC on
# the largest netlists. Their slack is therefore a little pessimistic.
SAW_AREA_UNITS := saw_xcor saw_tc saw_tc_lookup
export ABC_AREA = $(if $(filter $(SAW_TOP),$(SAW_AREA_UNITS)),1,0)

# -----------------------------------------------------------------------------
# Macros and corners
# -----------------------------------------------------------------------------
SAW_MACROS := fakeram7_256x256

export ADDITIONAL_LEFS  = $(foreach m,$(SAW_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(SAW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
# saw_regs has more pins than the die edge holds at 40 %, and saw_ctx left
# routing violations at 40 % that its detailed router did not clear
SAW_SPARSE_UNITS := saw_regs saw_ctx
export CORE_UTILIZATION ?= $(if $(filter $(SAW_TOP),$(SAW_SPARSE_UNITS)),30,40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.55
export MACRO_PLACE_HALO  = 2 2
