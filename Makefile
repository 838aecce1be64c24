# ============================================================================
# Makefile : lint, elaboration, tests and sign-off runs
# ============================================================================

BUILDS      := handset smallcell l16
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all setup lint lint-layout elab test seeds coverage mutants mutant-proofs mutant-runs formal tables synth-check synth synth-top pnr gatesim power bler clean

all: lint elab test

setup:
	$(PYTHON) -m pip install --quiet -r requirements.txt

# ----------------------------------------------------------------------------
# Lint and elaboration
# ----------------------------------------------------------------------------

# Every lint, elaboration and corner run is a target of its own, run by a
# sub-make in a pool of CHECK_JOBS. Make starts them in the order listed,
# so the longest come first. -k lets every job report before the goal fails,
# and -O keeps the output of each job together. When lint and elab are both
# goals (or all), lint runs the two sets in one pool and elab has nothing left
# to do.
CHECK_JOBS     ?= $(JOBS)
CHECK_MAKE      = $(MAKE) --no-print-directory -j$(CHECK_JOBS) -O -k
top_of          = $(if $(filter layout,$(1)),gw_core,gw_top)

CORNERS        := $(shell $(PYTHON) scripts/corners.py --list)
LINT_VERILATOR := $(addprefix lint-verilator-,$(BUILDS) layout)
LINT_SLANG     := $(addprefix lint-slang-,$(BUILDS) layout)
ELAB_BUILDS    := $(addprefix elab-,$(BUILDS) layout)
ELAB_CORNERS   := $(addprefix corner-,$(CORNERS))

LINT_JOBS      := $(LINT_VERILATOR) $(LINT_SLANG)
ELAB_JOBS      := $(ELAB_BUILDS) $(ELAB_CORNERS)
CHECK_ORDER    := $(filter-out %-layout,$(ELAB_BUILDS) $(LINT_VERILATOR)) elab-layout lint-verilator-layout \
                  $(ELAB_CORNERS) $(LINT_SLANG)
GOALS          := $(or $(MAKECMDGOALS),all)
BOTH_CHECKS    := $(or $(filter all,$(GOALS)),$(and $(filter lint,$(GOALS)),$(filter elab,$(GOALS))))

.PHONY: check-corners $(LINT_JOBS) $(ELAB_JOBS)

lint:
	@$(CHECK_MAKE) $(if $(BOTH_CHECKS),check-corners $(CHECK_ORDER),$(LINT_JOBS))
	@echo "lint: clean$(if $(BOTH_CHECKS), and elab: clean)"

elab:
	@$(if $(BOTH_CHECKS),echo "elab: run in the lint pool",$(CHECK_MAKE) check-corners $(ELAB_JOBS) && echo "elab: clean")

# The layout build holds gw_core alone
lint-layout:
	@$(CHECK_MAKE) lint-verilator-layout lint-slang-layout
	@echo "lint-layout: clean"

# An empty corner list would skip every corner, so it fails
check-corners:
	@test -n "$(CORNERS)" || { echo "elab: scripts/corners.py --list gave no corners"; exit 1; }

$(LINT_VERILATOR): lint-verilator-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall lint/verilator.vlt -f rtl/gw_$*.f --top-module $(call top_of,$*)

$(LINT_SLANG): lint-slang-%:
	@echo "lint: slang $*"
	@slang -q --top $(call top_of,$*) -f rtl/gw_$*.f

# Latches, loops, undriven and multiply driven nets in Yosys
$(ELAB_BUILDS): elab-%:
	@$(PYTHON) scripts/elab.py $* $(call top_of,$*)

# slang at the ends of the parameter ranges
$(ELAB_CORNERS): corner-%:
	@$(PYTHON) scripts/corners.py $*

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------

# A full run keeps only the executable of each image, and the objects of the
# images that the mutants copy until they have run. KEEP_OBJECTS=1 keeps
# every image whole for quick rebuilds.
KEEP_OBJECTS ?= 0
PRUNE         = $(if $(filter 1,$(KEEP_OBJECTS)),,--prune)

test:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) $(PRUNE) $(TESTS)

# ----------------------------------------------------------------------------
# Seed sweep of the random tests, outside CI
# ----------------------------------------------------------------------------

# The suite draws its own seeds below 100, so the sweep starts at 101
SEEDS ?= 101-120

seeds:
	$(PYTHON) scripts/seed_sweep.py -j $(JOBS) --seeds $(SEEDS) $(TESTS)

# ----------------------------------------------------------------------------
# Coverage of rtl/ over the simulation tests, outside CI
# ----------------------------------------------------------------------------

COV_JOBS ?= 2
COV_ARGS ?=

coverage:
	$(PYTHON) scripts/coverage.py -j $(COV_JOBS) $(COV_ARGS) $(TESTS)

tables:
	$(PYTHON) scripts/gen_tables.py

clean:
	rm -rf build

# ----------------------------------------------------------------------------
# Synthesis and timing of one module (default gw_core) in ASAP7
# ----------------------------------------------------------------------------

SYN_TOP       ?= gw_core
SYN_BUILD     ?= handset
SYN_DIR       := build/syn/$(SYN_TOP)_$(SYN_BUILD)
SYN_BASE      := $(SYN_DIR)/results/asap7/$(SYN_TOP)_$(SYN_BUILD)/base
SYN_FLOW       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                 GW_BUILD=$(SYN_BUILD) GW_ROOT=$(CURDIR)
SYN_LIBS       = $$($(SYN_FLOW) DESIGN_NAME=$(SYN_TOP) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')
SYN_LIBS_BC    = $$($(SYN_FLOW) DESIGN_NAME=$(SYN_TOP) -s print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: //')

synth-check:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME (the OpenROAD flow scripts) is not set"; exit 1; }
	@command -v sta >/dev/null || { echo "synth: sta not found"; exit 1; }

# syn/sta.tcl runs once per corner: setup at WC, reset recovery and removal
# at both. The summary fails on any negative slack.
synth: synth-check
	mkdir -p $(SYN_DIR)
	cd $(SYN_DIR) && $(SYN_FLOW) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(CURDIR)/$(SYN_DIR) synth
	cd $(SYN_DIR) && NETLIST=$(CURDIR)/$(SYN_BASE)/1_2_yosys.v DESIGN_NAME=$(SYN_TOP) \
	  SDC_FILE=$(CURDIR)/syn/constraint.sdc WC_LIB_FILES="$(SYN_LIBS)" \
	  sta -exit $(CURDIR)/syn/sta.tcl > timing.rpt 2>&1; status=$$?; cat timing.rpt; exit $$status
	cd $(SYN_DIR) && NETLIST=$(CURDIR)/$(SYN_BASE)/1_2_yosys.v DESIGN_NAME=$(SYN_TOP) \
	  SDC_FILE=$(CURDIR)/syn/constraint.sdc STA_CORNER=BC BC_LIB_FILES="$(SYN_LIBS_BC)" \
	  sta -exit $(CURDIR)/syn/sta.tcl > timing_bc.rpt 2>&1; status=$$?; cat timing_bc.rpt; exit $$status
	$(PYTHON) syn/summary.py --top $(SYN_TOP) --netlist $(SYN_BASE)/1_2_yosys.v --timing $(SYN_DIR)/timing.rpt \
	  --timing-bc $(SYN_DIR)/timing_bc.rpt --libs "$(SYN_LIBS)" > $(SYN_DIR)/summary.txt; \
	  status=$$?; cat $(SYN_DIR)/summary.txt; exit $$status

# ----------------------------------------------------------------------------
# Hierarchical timing of gw_top: units as Liberty models of their netlists
# ----------------------------------------------------------------------------

# Each unit is synthesized alone and replaced in gw_top by the timing model
# that OpenSTA writes from its netlist. The yosys abc pass is skipped
# (SYNTH_ARGS=-noabc), because on gw_sched it runs for more than 25 minutes.
# A unit's netlist is rebuilt by the flow whenever a file of the build is
# newer, and its model and reports whenever the netlist, syn/sta.tcl or the
# SDC is. The units run one after another to bound the memory in use.
SYN_UNITS     := gw_core gw_enc gw_sched
TOP_DIR       := build/syn/gw_top_$(SYN_BUILD)
TOP_BASE      := $(TOP_DIR)/results/asap7/gw_top_$(SYN_BUILD)/base
unit_dir       = build/syn/$(1)_$(SYN_BUILD)
unit_net       = $(call unit_dir,$(1))/results/asap7/$(1)_$(SYN_BUILD)/base/1_2_yosys.v

synth-top: synth-check
	mkdir -p $(TOP_DIR)
	@set -e; for unit in $(SYN_UNITS); do \
	  dir=build/syn/$${unit}_$(SYN_BUILD); net=$$dir/results/asap7/$${unit}_$(SYN_BUILD)/base/1_2_yosys.v; \
	  mkdir -p $$dir; \
	  echo "synth-top: $$unit, $(SYN_BUILD) build"; \
	  (cd $$dir && $(SYN_FLOW) DESIGN_NAME=$$unit WORK_HOME=$(CURDIR)/$$dir SYNTH_ARGS=-noabc $(CURDIR)/$$net); \
	  lib=$(TOP_DIR)/$$unit.lib; bc=$(TOP_DIR)/$${unit}_bc.rpt; \
	  if [ -s $$lib ] && [ $$lib -nt $$net ] && [ $$lib -nt syn/sta.tcl ] && [ $$lib -nt syn/constraint.sdc ] \
	    && [ -s $$bc ] && [ $$bc -nt $$lib ]; then continue; fi; \
	  rm -f $$lib $$bc; \
	  NETLIST=$$net DESIGN_NAME=$$unit SDC_FILE=syn/constraint.sdc WC_LIB_FILES="$(SYN_LIBS)" \
	    MODEL_OUT=$$lib sta -exit syn/sta.tcl > $(TOP_DIR)/$$unit.rpt 2>&1 \
	    || { tail -20 $(TOP_DIR)/$$unit.rpt; rm -f $$lib; exit 1; }; \
	  NETLIST=$$net DESIGN_NAME=$$unit SDC_FILE=syn/constraint.sdc STA_CORNER=BC BC_LIB_FILES="$(SYN_LIBS_BC)" \
	    sta -exit syn/sta.tcl > $$bc.tmp 2>&1 \
	    || { tail -20 $$bc.tmp; rm -f $$lib; exit 1; }; \
	  mv $$bc.tmp $$bc; \
	done
	cd $(TOP_DIR) && $(SYN_FLOW) DESIGN_NAME=gw_top WORK_HOME=$(CURDIR)/$(TOP_DIR) SYNTH_ARGS=-noabc \
	  SYNTH_BLACKBOXES="$(SYN_UNITS)" SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/blackbox_cost.tcl \
	  $(CURDIR)/$(TOP_BASE)/1_2_yosys.v
	NETLIST=$(TOP_BASE)/1_2_yosys.v DESIGN_NAME=gw_top SDC_FILE=syn/constraint.sdc WC_LIB_FILES="$(SYN_LIBS)" \
	  MODEL_LIBS="$(foreach unit,$(SYN_UNITS),$(TOP_DIR)/$(unit).lib)" BLACKBOXES="$(SYN_UNITS)" \
	  sta -exit syn/sta.tcl > $(TOP_DIR)/timing.rpt 2>&1 || { tail -20 $(TOP_DIR)/timing.rpt; exit 1; }
	NETLIST=$(TOP_BASE)/1_2_yosys.v DESIGN_NAME=gw_top SDC_FILE=syn/constraint.sdc STA_CORNER=BC \
	  BC_LIB_FILES="$(SYN_LIBS_BC)" MODEL_LIBS="$(foreach unit,$(SYN_UNITS),$(TOP_DIR)/$(unit).lib)" \
	  sta -exit syn/sta.tcl > $(TOP_DIR)/timing_bc.rpt 2>&1 || { tail -20 $(TOP_DIR)/timing_bc.rpt; exit 1; }
	$(PYTHON) syn/summary.py --top gw_top --netlist $(TOP_BASE)/1_2_yosys.v --timing $(TOP_DIR)/timing.rpt \
	  --timing-bc $(TOP_DIR)/timing_bc.rpt --libs "$(SYN_LIBS)" --blackboxes "$(SYN_UNITS)" \
	  --box-netlists "$(foreach unit,$(SYN_UNITS),$(call unit_net,$(unit)))" \
	  --box-timing "$(foreach unit,$(SYN_UNITS),$(TOP_DIR)/$(unit).rpt)" \
	  --box-timing-bc "$(foreach unit,$(SYN_UNITS),$(TOP_DIR)/$(unit)_bc.rpt)" > $(TOP_DIR)/summary.txt; \
	  status=$$?; cat $(TOP_DIR)/summary.txt; exit $$status

# ----------------------------------------------------------------------------
# Layout of gw_core in the reduced build, ASAP7 (syn/pnr)
# ----------------------------------------------------------------------------

# PNR_STAGE=synth stops after synthesis, which the report does not cover,
# so only a run to finish is reported.
PNR_DIR    ?= build/pnr
PNR_STAGE  ?= finish
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk
PNR_FLOW    = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) GW_ROOT=$(CURDIR)
PNR_BASE    = $(PNR_DIR)/results/asap7/gw_core_layout/base

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME (the OpenROAD flow scripts) is not set"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(PNR_FLOW) WORK_HOME=$(CURDIR)/$(PNR_DIR) $(PNR_STAGE)
	$(if $(filter finish,$(PNR_STAGE)),$(PYTHON) scripts/pnr_report.py $(PNR_DIR))

# Reset check in Icarus, and tb_core on the RTL and on the layout netlist in
# Verilator. GATE_NETLIST names another netlist of gw_core.
GATE_NETLIST ?=

gatesim:
	$(PYTHON) scripts/gatesim.py $(if $(GATE_NETLIST),--netlist $(GATE_NETLIST))

# Power of the routed netlist for each activity run of make gatesim, at the
# slow corner of the layout flow. POWER_SPEF=none analyzes an unrouted
# netlist with an ideal clock.
POWER_NETLIST ?= $(PNR_BASE)/6_final.v
POWER_SPEF    ?= $(PNR_BASE)/6_final.spef
POWER_LIBS     = $$($(PNR_FLOW) --no-print-directory -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')

power:
	@test -n "$(FLOW_HOME)" || { echo "power: FLOW_HOME (the OpenROAD flow scripts) is not set"; exit 1; }
	$(PYTHON) scripts/power.py --netlist $(POWER_NETLIST) --spef $(POWER_SPEF) --libs "$(POWER_LIBS)"

# ----------------------------------------------------------------------------
# Error-rate sweep of the reference model, outside CI
# ----------------------------------------------------------------------------

BLER_PROCESSES ?= 3
BLER_MINUTES   ?= 90
BLER_SPC       ?= 0
BLER_L         ?= 8
BLER_FIRST     ?= 0
BLER_KNOWN     ?= 0
BLER_NOISE     ?= 40000
BLER_DIR       := build/bler$(if $(filter-out 8,$(BLER_L)),/l$(BLER_L))$(if $(filter 1,$(BLER_SPC)),/spc)$(if $(filter-out 0,$(BLER_FIRST)),/first$(BLER_FIRST))$(if $(filter-out 0,$(BLER_KNOWN)),/known$(BLER_KNOWN))

# points around 1 % BLER, lower at L = 16
BLER_POINTS_8    := 512:1.6,1.8,2.0,2.2 1024:1.4,1.55,1.7,1.85
BLER_POINTS_16   := 512:1.5,1.7,1.9,2.1 1024:1.35,1.5,1.65,1.8
BLER_POINTS_PBCH := pbch:2.6,2.9,3.2,3.5,3.8
BLER_POINTS      := $(or $(BLER_POINTS_$(BLER_L)),$(BLER_POINTS_8))$(if $(filter-out 0,$(BLER_KNOWN)), $(BLER_POINTS_PBCH))

# known bits add PBCH and the fixed point without them
BLER_CODES    := 512 1024$(if $(filter-out 0,$(BLER_KNOWN)), pbch)
BLER_EXTRA    := $(filter-out 0,$(BLER_FIRST) $(BLER_KNOWN))
BLER_DECODERS := $(if $(BLER_EXTRA),--decoders fixed float$(if $(filter-out 0,$(BLER_FIRST)), adaptive)$(if $(filter-out 0,$(BLER_KNOWN)), zero_mask))

bler:
	mkdir -p $(BLER_DIR)
	PYTHONPATH=model $(PYTHON) -m gwmodel.bler --n $(BLER_CODES) --list $(BLER_L) \
	  --points $(BLER_POINTS) --min-errors 100 --max-frames 60000 \
	  --processes $(BLER_PROCESSES) --minutes $(BLER_MINUTES) $(if $(filter 1,$(BLER_SPC)),--spc) \
	  $(BLER_DECODERS) $(if $(filter-out 0,$(BLER_FIRST)),--first-list $(BLER_FIRST)) \
	  $(if $(filter-out 0,$(BLER_KNOWN)),--known $(BLER_KNOWN)) $(if $(BLER_EXTRA),--noise-frames $(BLER_NOISE)) \
  --out $(BLER_DIR)/summary.json | tee $(BLER_DIR)/table.txt

# The equivalence proofs of the waived rows do not need the test images, so
# CI starts them beside the tests and runs the mutants afterwards.
mutants:
	$(PYTHON) scripts/mutants.py run $(PRUNE)

mutant-proofs:
	$(PYTHON) scripts/mutants.py run --part proofs

mutant-runs:
	$(PYTHON) scripts/mutants.py run --part runs $(PRUNE)

# ----------------------------------------------------------------------------
# Formal: every SymbiYosys proof, three at once and the longest first
# ----------------------------------------------------------------------------

# The limit is wall-clock time per proof. With three proofs at once on a
# machine loaded by three synthesis runs, the longest proof took 205 s. In
# CI they run beside the tests, which once made a sorter proof take 1.4
# times its time in a quieter run, so the limit is about six times 205 s.
FORMAL_JOBS  ?= 3
FORMAL_LIMIT ?= 1200

formal:
	$(PYTHON) formal/run_formal.py -j $(FORMAL_JOBS) --limit $(FORMAL_LIMIT)
