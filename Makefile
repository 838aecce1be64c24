# ============================================================================
# Makefile : lint, elaboration, tests and sign-off runs
# ============================================================================

BUILDS      := handset smallcell
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all setup lint lint-layout elab test mutants formal tables synth pnr gatesim bler clean

all: lint elab test

setup:
	$(PYTHON) -m pip install --quiet -r requirements.txt

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build
# ----------------------------------------------------------------------------

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  verilator --lint-only -Wall lint/verilator.vlt -f rtl/gw_$$build.f --top-module gw_top; \
	  echo "lint: slang $$build"; \
	  slang -q --top gw_top -f rtl/gw_$$build.f; \
	done
	@echo "lint: clean"

# Layout build at gw_core, since gw_sched and gw_result need two cores
lint-layout:
	verilator --lint-only -Wall lint/verilator.vlt -f rtl/gw_layout.f --top-module gw_core
	slang -q --top gw_core -f rtl/gw_layout.f
	@echo "lint-layout: clean"

# ----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------

elab:
	@set -e; for build in $(BUILDS); do \
	  $(PYTHON) scripts/elab.py $$build; \
	done

# ----------------------------------------------------------------------------
# Simulation tests
# ----------------------------------------------------------------------------

test:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) $(TESTS)

tables:
	$(PYTHON) scripts/gen_tables.py

clean:
	rm -rf build

# ----------------------------------------------------------------------------
# Synthesis and timing of one module (default gw_core) in ASAP7
# ----------------------------------------------------------------------------

SYN_TOP   ?= gw_core
SYN_BUILD ?= handset
SYN_DIR   := build/syn/$(SYN_TOP)_$(SYN_BUILD)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME (the OpenROAD flow scripts) is not set"; exit 1; }
	@command -v sta >/dev/null || { echo "synth: sta not found"; exit 1; }
	mkdir -p $(SYN_DIR)
	cd $(SYN_DIR) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(SYN_TOP) GW_BUILD=$(SYN_BUILD) GW_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(SYN_DIR) synth
	cd $(SYN_DIR) && NETLIST=$$(ls results/asap7/$(SYN_TOP)_$(SYN_BUILD)/base/1_synth.v results/asap7/$(SYN_TOP)_$(SYN_BUILD)/base/1_2_yosys.v 2>/dev/null | head -1) \
	  DESIGN_NAME=$(SYN_TOP) SDC_FILE=$(CURDIR)/syn/constraint.sdc \
	  WC_LIB_FILES="$$($(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(SYN_TOP) GW_BUILD=$(SYN_BUILD) GW_ROOT=$(CURDIR) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	  sta -exit $(CURDIR)/syn/sta.tcl | tee timing.rpt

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

# Reset check in Icarus and tb_core in Verilator on the layout netlist
gatesim:
	$(PYTHON) scripts/gatesim.py

# ----------------------------------------------------------------------------
# Error-rate sweep of the reference model, outside CI
# ----------------------------------------------------------------------------

bler:
	cd model && $(PYTHON) -m gwmodel.bler --n 512 1024 --ebn0 1.25 1.5 1.75 2.0 2.25 2.5 --frames 2000 --processes $(JOBS)

mutants:
	$(PYTHON) scripts/mutants.py run

formal:
	$(PYTHON) formal/run_formal.py path
	bash formal/sched/run_proofs.sh
