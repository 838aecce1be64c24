# ============================================================================
# Makefile : lint, elaboration, tests and sign-off runs
# ============================================================================

BUILDS      := handset smallcell
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all setup lint lint-layout elab test coverage mutants formal tables synth pnr gatesim bler clean

all: lint elab test

setup:
	$(PYTHON) -m pip install --quiet -r requirements.txt

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build
# ----------------------------------------------------------------------------

lint: lint-layout
	@set -e; for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/gw_$$build.f --top-module gw_top; \
	  echo "lint: slang $$build"; \
	  slang -q --top gw_top -f rtl/gw_$$build.f; \
	done
	@echo "lint: clean"

# The layout build holds gw_core alone
lint-layout:
	verilator --lint-only -Wall lint/verilator.vlt -f rtl/gw_layout.f --top-module gw_core
	slang -q --top gw_core -f rtl/gw_layout.f
	@echo "lint-layout: clean"

# ----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets, then
# slang at the corners of the parameter ranges
# ----------------------------------------------------------------------------

elab:
	@set -e; for build in $(BUILDS); do \
	  $(PYTHON) scripts/elab.py $$build gw_top; \
	done
	$(PYTHON) scripts/elab.py layout gw_core
	$(PYTHON) scripts/corners.py

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------

test:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) $(TESTS)

# ----------------------------------------------------------------------------
# Coverage of rtl/ over the simulation tests, outside CI
# ----------------------------------------------------------------------------

COV_JOBS ?= 2

coverage:
	$(PYTHON) scripts/coverage.py -j $(COV_JOBS) $(TESTS)

tables:
	$(PYTHON) scripts/gen_tables.py

clean:
	rm -rf build

# ----------------------------------------------------------------------------
# Synthesis and timing of one module (default gw_core) in ASAP7
# ----------------------------------------------------------------------------

# gw_top is synthesized with its decoder cores, encoder and scheduler as
# black boxes, each synthesized alone. A whole top does not fit the memory of
# one run (the encoder's technology mapping alone passes 7 GB), and mapping
# the scheduler's pool takes more than 15 minutes. Each black box is timed
# against a Liberty budget model that gives its pins the SDC input and
# output delays of its own run. Such a run stops at the netlist, because the
# database step needs a LEF view of every black box.
SYN_TOP       ?= gw_core
SYN_BUILD     ?= handset
SYN_BLACKBOX  ?= $(if $(filter gw_top,$(SYN_TOP)),gw_core gw_enc gw_sched)
SYN_DIR       := build/syn/$(SYN_TOP)_$(SYN_BUILD)
SYN_BASE      := $(SYN_DIR)/results/asap7/$(SYN_TOP)_$(SYN_BUILD)/base
SYN_BOX_NETS  ?= $(foreach box,$(SYN_BLACKBOX),build/syn/$(box)_$(SYN_BUILD)/results/asap7/$(box)_$(SYN_BUILD)/base/1_2_yosys.v)
SYN_FLOW       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                 DESIGN_NAME=$(SYN_TOP) GW_BUILD=$(SYN_BUILD) GW_ROOT=$(CURDIR)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME (the OpenROAD flow scripts) is not set"; exit 1; }
	@command -v sta >/dev/null || { echo "synth: sta not found"; exit 1; }
	mkdir -p $(SYN_DIR)
	cd $(SYN_DIR) && $(SYN_FLOW) WORK_HOME=$(CURDIR)/$(SYN_DIR) SYNTH_BLACKBOXES="$(SYN_BLACKBOX)" \
	  $(if $(SYN_BLACKBOX),SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/blackbox_cost.tcl $(CURDIR)/$(SYN_BASE)/1_2_yosys.v,synth)
	rm -f $(SYN_DIR)/budget.lib
	$(if $(SYN_BLACKBOX),$(PYTHON) syn/box_budget.py --rtlil $(SYN_BASE)/1_1_yosys_canonicalize.rtlil \
	  --module $(SYN_BLACKBOX) --sdc syn/constraint.sdc --out $(SYN_DIR)/budget.lib)
	cd $(SYN_DIR) && NETLIST=$(CURDIR)/$(SYN_BASE)/1_2_yosys.v DESIGN_NAME=$(SYN_TOP) \
	  SDC_FILE=$(CURDIR)/syn/constraint.sdc BUDGET_LIB=$(if $(SYN_BLACKBOX),$(CURDIR)/$(SYN_DIR)/budget.lib) \
	  BLACKBOXES="$(SYN_BLACKBOX)" \
	  WC_LIB_FILES="$$($(SYN_FLOW) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	  sta -exit $(CURDIR)/syn/sta.tcl > timing.rpt 2>&1; status=$$?; cat timing.rpt; exit $$status
	$(PYTHON) syn/summary.py --top $(SYN_TOP) --netlist $(SYN_BASE)/1_2_yosys.v --timing $(SYN_DIR)/timing.rpt \
	  --libs "$$(cd $(SYN_DIR) && $(SYN_FLOW) -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	  --blackboxes "$(SYN_BLACKBOX)" --box-netlists "$(SYN_BOX_NETS)" > $(SYN_DIR)/summary.txt; \
	  status=$$?; cat $(SYN_DIR)/summary.txt; exit $$status

# ----------------------------------------------------------------------------
# Layout of gw_core in the reduced build, ASAP7 (syn/pnr)
# ----------------------------------------------------------------------------

PNR_DIR    := build/pnr
PNR_CONFIG := $(CURDIR)/syn/pnr/config.mk

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME (the OpenROAD flow scripts) is not set"; exit 1; }
	mkdir -p $(PNR_DIR)
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(PNR_CONFIG) GW_ROOT=$(CURDIR) \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) finish
	$(PYTHON) scripts/pnr_report.py $(PNR_DIR)

# Reset check in Icarus, and tb_core on the RTL and on the layout netlist in
# Verilator. GATE_NETLIST names another netlist of gw_core.
GATE_NETLIST ?=

gatesim:
	$(PYTHON) scripts/gatesim.py $(if $(GATE_NETLIST),--netlist $(GATE_NETLIST))

# ----------------------------------------------------------------------------
# Error-rate sweep of the reference model, outside CI
# ----------------------------------------------------------------------------

BLER_PROCESSES ?= 3
BLER_MINUTES   ?= 90
BLER_SPC       ?= 0
BLER_DIR       := build/bler$(if $(filter 1,$(BLER_SPC)),/spc)

bler:
	mkdir -p $(BLER_DIR)
	PYTHONPATH=model $(PYTHON) -m gwmodel.bler --n 512 1024 \
	  --points 512:1.6,1.8,2.0,2.2 1024:1.4,1.55,1.7,1.85 --min-errors 100 --max-frames 60000 \
	  --processes $(BLER_PROCESSES) --minutes $(BLER_MINUTES) $(if $(filter 1,$(BLER_SPC)),--spc) \
	  --out $(BLER_DIR)/summary.json | tee $(BLER_DIR)/table.txt

mutants:
	$(PYTHON) scripts/mutants.py run

# ----------------------------------------------------------------------------
# Formal: every SymbiYosys proof, at most three solver processes at once
# ----------------------------------------------------------------------------

FORMAL_JOBS  ?= 3
FORMAL_LIMIT ?= 420

formal:
	$(PYTHON) formal/run_formal.py -j $(FORMAL_JOBS) --limit $(FORMAL_LIMIT)
