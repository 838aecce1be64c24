# ============================================================================
# Makefile : lint, elaboration, tests and sign-off runs
# ============================================================================

BUILDS      := handset smallcell
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

.PHONY: all setup lint elab test mutants model tables synth clean

all: lint elab test

setup:
	$(PYTHON) -m pip install --quiet -r requirements.txt

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each build
# ----------------------------------------------------------------------------

lint:
	@set -e; for build in $(BUILDS); do \
	  echo "lint: verilator $$build"; \
	  verilator --lint-only -Wall -Wno-UNUSED lint/verilator.vlt -f rtl/gw_$$build.f --top-module gw_top; \
	  echo "lint: slang $$build"; \
	  slang -q --top gw_top -f rtl/gw_$$build.f; \
	done
	@echo "lint: clean"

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
