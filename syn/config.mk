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

export PLATFORM = asap7

# Sources in file-list order, comments and options dropped
export VERILOG_FILES = $(addprefix $(REPO_HOME)/, \
  $(shell grep -v -E '^[[:space:]]*($$|#|//|[-+])' $(REPO_HOME)/rtl/bdt.f))

# LAYOUT=1 takes the reduced size of bdt_layout_top (4 domains of 12
# entries, 19 modules), because the full size is far past what routes here.
# BUILD=reduced removes the preemptive path, sequencer and droop loop.
ifeq ($(LAYOUT),1)
  export DESIGN_NAME   = bdt_layout_top
  export VERILOG_FILES += $(SYN_HOME)/bdt_layout_top.sv
else
  export DESIGN_NAME   = bdt_top
endif

ifeq ($(BUILD),reduced)
  export VERILOG_TOP_PARAMS = PREEMPT_EN 0 PROGRESSIVE_EN 0 DROOP_EN 0
endif

export VERILOG_INCLUDE_DIRS = $(REPO_HOME)/rtl
export VERILOG_DEFINES      = -D SYNTHESIS
export SDC_FILE             = $(SYN_HOME)/constraint.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Kept hierarchical, each module is mapped on its own. The speed script
# maps the admission queue both smaller and faster than the area script,
# which left its adders and OR trees as chains, so it is used.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ABC_AREA                = 0

# ============================================================================
# Corners
# ============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION  = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60
