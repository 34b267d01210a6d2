# ============================================================================
# config.mk : OpenROAD flow set-up of the governor on ASAP7
# ============================================================================

SYN_HOME  := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_HOME := $(abspath $(SYN_HOME)/..)

ifeq ($(wildcard $(REPO_HOME)/rtl/bdt.f),)
  $(error rtl/bdt.f is missing)
endif

# ============================================================================
# Design
# ============================================================================

export PLATFORM    = asap7
export DESIGN_NAME = bdt_top

# Sources in file-list order, comments and options dropped
export VERILOG_FILES = $(addprefix $(REPO_HOME)/, \
  $(shell grep -v -E '^[[:space:]]*($$|#|//|[-+])' $(REPO_HOME)/rtl/bdt.f))

export VERILOG_INCLUDE_DIRS = $(REPO_HOME)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS
export SDC_FILE             = $(SYN_HOME)/constraint.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ============================================================================
# Corners
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
