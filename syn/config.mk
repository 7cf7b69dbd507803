# =============================================================================
# config.mk : OpenROAD flow settings for wtt_core and its units on ASAP7
# =============================================================================

SYN_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# UNIT names one module to lay out alone; empty means the whole core
UNIT ?=
TOP  := $(if $(UNIT),$(UNIT),wtt_core)

export PLATFORM           = asap7
export DESIGN_NAME        = $(TOP)
export DESIGN_NICKNAME    = $(TOP)
export VERILOG_FILES      = $(addprefix $(REPO_DIR)/,$(shell cat $(REPO_DIR)/rtl/wtt.f))
export SDC_FILE           = $(REPO_DIR)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE     =

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

export CORE_UTILIZATION   = 40
export PLACE_DENSITY      = 0.55

# The register file is mostly flops with a tie cell each and routes without
# congestion, but the detailed router holds a quarter of the die's tiles at
# once, so its memory follows the die area. At 25 % utilization the first
# pass peaked at 18 GB. It is placed dense to keep the die small.
ifeq ($(UNIT),wtt_regs)
export CORE_UTILIZATION   = 60
export PLACE_DENSITY      = 0.75
endif
