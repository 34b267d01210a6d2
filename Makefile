# ============================================================================
# Makefile : lint, elaboration, regression, coverage, formal, synthesis, layout, mutants
# ============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

TOP      := bdt_top
FILELIST := rtl/bdt.f
INCDIR   := rtl
BUILD    := build
INFRA    := $(BUILD)/infra

# Shipped builds and their top-level parameter overrides
BUILDS         := full reduced
PARAMS_full    :=
PARAMS_reduced := PREEMPT_EN=0 PROGRESSIVE_EN=0 DROOP_EN=0

# Extra arguments of the regression runner, e.g. RUN_ARGS="--bench adm"
RUN_ARGS ?=

# COVERAGE=1 builds the regression with line, branch and cover-point coverage
# and keeps each test's data for make coverage.
COVERAGE ?=

# Yosys-abc hangs with a long TMPDIR, so every Yosys run gets /tmp.
YOSYS := TMPDIR=/tmp yosys

.PHONY: all lint elab test coverage formal formal-ci synth synth-report mutants clean
.PHONY: $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint elab test

# ============================================================================
# Lint
# ============================================================================

lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: $(FILELIST)
	@echo "lint-$*: verilator --lint-only -Wall"
	verilator --lint-only -Wall +incdir+$(INCDIR) -f $(FILELIST) \
	  --top-module $(TOP) $(addprefix -G,$(PARAMS_$*))
	@echo "lint-$*: slang -Werror"
	slang -q -Werror -I $(INCDIR) -f $(FILELIST) --top $(TOP) \
	  $(addprefix -G ,$(PARAMS_$*))

# ============================================================================
# Elaboration
# ============================================================================

ELAB_SCRIPT = \
  read_slang -D SYNTHESIS -I $(INCDIR) -f $(FILELIST) --top $(TOP) \
    $(addprefix -G ,$(PARAMS_$*)); \
  hierarchy -check -top $(TOP); \
  proc; \
  flatten; \
  opt_clean; \
  check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: $(FILELIST)
	@mkdir -p $(INFRA)
	$(YOSYS) -q -l $(INFRA)/elab-$*.log -p '$(ELAB_SCRIPT); write_rtlil $(INFRA)/elab-$*.il'
	@# Read_slang ties undriven bits to x, which check cannot see, so look for
	@# wires tied to x or z. Don't-care inputs of cells made by proc are fine.
	@if grep -n -E "^  connect .*[0-9]+'[01xz]*[xz]" $(INFRA)/elab-$*.il; then \
	  echo "elab-$*: wires above are undriven or tied to x or z"; exit 1; fi
	@echo "elab-$*: passed hierarchy -check, check -assert (no combinational loop" \
	  "or multiply driven net), no undriven or x-tied wire and no latch"

# ============================================================================
# Regression
# ============================================================================

test:
	python3 dv/run_tests.py $(if $(COVERAGE),--coverage) $(RUN_ARGS)

# ============================================================================
# Coverage
# ============================================================================

# Merges the data of the last make test COVERAGE=1 and reports lines and
# branches per RTL file, the exclusions, the cover points and the tests that
# the review tables and the targets name. Fails below 90% or on a missing part.
coverage:
	python3 dv/coverage_report.py

# ============================================================================
# Formal
# ============================================================================

# Every SymbiYosys task, FORMAL_JOBS at a time with the time-out of its
# .sby line. The table goes to build/formal/results.txt. The CI set of
# dv/formal/ci.list must finish within FORMAL_BUDGET seconds and writes
# build/formal/results_ci.txt; it holds about 90 minutes of summed task time.
FORMAL_JOBS   ?= 4
FORMAL_BUDGET ?= 3000

formal:
	python3 dv/formal/run_formal.py -j $(FORMAL_JOBS)

formal-ci:
	python3 dv/formal/run_formal.py --ci -j $(FORMAL_JOBS) --budget $(FORMAL_BUDGET)

# ============================================================================
# Synthesis
# ============================================================================

# The machine is shared, so the flow gets two cores unless told otherwise.
# LAYOUT=1 synthesizes the reduced size in the work folder of make pnr, so
# that the layout and make gate start from the same netlist. UNIT=<module>
# takes that module alone at its default (full-size) parameters, for
# synthesis and layout, and the report then prints each group's worst path.
UNIT      ?=
SYN_DESIGN = $(or $(UNIT),$(if $(filter 1,$(LAYOUT)),bdt_layout_top,bdt_top))
SYN_WORK   = $(if $(filter 1,$(LAYOUT)),$(PNR_WORK),$(CURDIR)/$(BUILD)/syn$(UNIT:%=_%))
SYN_CORES ?= 2
FLOW_MAKE  = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
  $(UNIT:%=DESIGN_NAME=%)

synth: check-flow
	$(FLOW_MAKE) synth
	$(MAKE) --no-print-directory synth-report

synth-report: check-flow
	python3 syn/report.py --work $(SYN_WORK) --design $(SYN_DESIGN) $(if $(UNIT),--full) \
	  --libs "$$($(FLOW_MAKE) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')"

# ============================================================================
# Layout
# ============================================================================

# The stock flow on the reduced size of bdt_layout_top, up to the final
# report. PNR_BUILD=reduced lays out the build without the optional units.
PNR_BUILD ?= full
PNR_WORK   = $(CURDIR)/$(BUILD)/pnr$(if $(filter reduced,$(PNR_BUILD)),_reduced)$(UNIT:%=_%)
PNR_CORES ?= 2
PNR_MAKE   = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) \
  LAYOUT=1 BUILD=$(PNR_BUILD) $(UNIT:%=DESIGN_NAME=%)

.PHONY: pnr pnr-report gate gate-rtl

pnr: check-flow
	$(PNR_MAKE) finish
	$(MAKE) --no-print-directory pnr-report

pnr-report: check-flow
	python3 syn/pnr_report.py --work $(PNR_WORK) --design $(or $(UNIT),bdt_layout_top) \
	  --libs-wc "$$($(PNR_MAKE) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  --libs-bc "$$($(PNR_MAKE) -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')"

# ============================================================================
# Gate-level simulation
# ============================================================================

# The synthesized netlist of the layout size in Icarus, every register
# starting unknown. The flow's synthesis step is rerun only when the RTL has
# changed. GATE_NETLIST names another netlist of bdt_layout_top.
GATE_NETLIST ?=
GATE_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_DIR     := $(BUILD)/gate

gate: check-flow
	@mkdir -p $(GATE_DIR)
	$(if $(GATE_NETLIST),,$(PNR_MAKE) synth)
	@start=$$(date +%s); \
	iverilog -g2012 -o $(GATE_DIR)/netlist.vvp -s bdt_netlist_tb -f dv/tb_netlist.f \
	  $(or $(GATE_NETLIST),$(PNR_WORK)/results/asap7/bdt_layout_top/base/1_2_yosys.v) \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v 2> $(GATE_DIR)/compile.log \
	  || { cat $(GATE_DIR)/compile.log; exit 1; }; \
	compiled=$$(date +%s); \
	vvp -n $(GATE_DIR)/netlist.vvp | tee $(GATE_DIR)/netlist.log; \
	echo "gate: compile $$((compiled - start)) s, run $$(($$(date +%s) - compiled)) s"
	@grep -q '^netlist: 1 passed, 0 failed$$' $(GATE_DIR)/netlist.log

# The same testbench on the RTL of bdt_layout_top in Verilator
gate-rtl:
	@mkdir -p $(GATE_DIR)
	verilator --binary --timing -j 2 -Wno-fatal -Wno-lint -Wno-style --unroll-count 4 \
	  +incdir+$(INCDIR) -f $(FILELIST) syn/bdt_layout_top.sv -f dv/tb_netlist.f \
	  --top-module bdt_netlist_tb -Mdir $(GATE_DIR)/rtl > $(GATE_DIR)/rtl_build.log 2>&1 \
	  || { tail -40 $(GATE_DIR)/rtl_build.log; exit 1; }
	$(GATE_DIR)/rtl/Vbdt_netlist_tb | tee $(GATE_DIR)/rtl.log
	@grep -q '^netlist: 1 passed, 0 failed$$' $(GATE_DIR)/rtl.log

.PHONY: check-flow
check-flow:
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "FLOW_HOME must name the OpenROAD flow scripts folder (flow/)"; exit 1; fi

# ============================================================================
# Mutants
# ============================================================================

# Every bench is built with the flags of make test COVERAGE=1, so after the
# regression a baseline comes from the compiler cache and a mutant compiles
# only the files its fault changed, with one job. CI runs a mutant per core.
MUTANT_JOBS ?= 4
MUTANT_ARGS ?=

mutants:
	python3 dv/mutants/run.py --jobs $(MUTANT_JOBS) $(MUTANT_ARGS)

clean:
	rm -rf $(BUILD)/regress $(BUILD)/syn $(BUILD)/syn_* $(BUILD)/pnr $(BUILD)/pnr_* $(BUILD)/gate \
	  $(BUILD)/mutants $(BUILD)/formal $(BUILD)/ccache $(BUILD)/ci $(INFRA)
