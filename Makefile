# ============================================================================
# Makefile : lint, test, elab, coverage, formal, mutants, model and layout
# ============================================================================

ROOT  := $(abspath .)
BUILD := $(ROOT)/build
JOBS  ?= $(shell nproc)

include tools/tools.mk
include syn/synth.mk
include syn/pnr.mk

BUILDS := gsw_top gsw_port gsw_core gsw_ctrl

# Full case statements keep a default so that synthesis and X propagation in
# simulation agree, which slang's extra set reports as redundant
SLANG_FLAGS := -Wextra -Wno-case-redundant-default

.PHONY: all lint test regress elab coverage formal model mutants clean venv

all: lint test elab

# ----------------------------------------------------------------------------
# Lint: Verilator and slang on each shipped build
# ----------------------------------------------------------------------------
lint:
	@mkdir -p $(BUILD)/results
	@: > $(BUILD)/results/lint.txt
	@for top in $(BUILDS); do \
	  if verilator --lint-only -Wall $(ROOT)/rtl/lint.vlt -F $(ROOT)/rtl/$$top.f \
	       --top-module $$top > $(BUILD)/results/lint_verilator_$$top.log 2>&1; then \
	    echo "PASS lint.verilator.$$top" >> $(BUILD)/results/lint.txt; \
	  else \
	    echo "FAIL lint.verilator.$$top" >> $(BUILD)/results/lint.txt; \
	    tail -n 20 $(BUILD)/results/lint_verilator_$$top.log; \
	  fi; \
	  if slang -F $(ROOT)/rtl/$$top.f --top $$top $(SLANG_FLAGS) \
	       > $(BUILD)/results/lint_slang_$$top.log 2>&1 && \
	     ! grep -q "warning:" $(BUILD)/results/lint_slang_$$top.log; then \
	    echo "PASS lint.slang.$$top" >> $(BUILD)/results/lint.txt; \
	  else \
	    echo "FAIL lint.slang.$$top" >> $(BUILD)/results/lint.txt; \
	    grep -E "warning:|error:" $(BUILD)/results/lint_slang_$$top.log | head -n 20; \
	  fi; \
	done
	@cat $(BUILD)/results/lint.txt
	@! grep -q ^FAIL $(BUILD)/results/lint.txt

# ----------------------------------------------------------------------------
# Test: unit and top-level tests in the simulator and in Verilator
# ----------------------------------------------------------------------------
# make regress adds the simulator's random-start runs and further seeds, which
# CI leaves out for its time on two cores.
#
# The root-complex test runs under cocotb from a virtual environment of its
# own. A failed install leaves that test to fail, not the others.
COCOTB_VENV ?= $(BUILD)/venv
export COCOTB_VENV

test regress:
	@$(MAKE) --no-print-directory venv || echo "cocotb environment not installed"
	@$(ROOT)/dv/run_tests.sh $(BUILD)/$@ $(JOBS) $(SIM_RUN) $(COCOTB_RUN) $@

venv: $(COCOTB_VENV)/installed

$(COCOTB_VENV)/installed: $(ROOT)/dv/cocotb/requirements.txt
	@rm -rf $(COCOTB_VENV)
	@python3 -m venv $(COCOTB_VENV)
	@$(COCOTB_VENV)/bin/pip install -q -r $< > $(BUILD)/venv_install.log 2>&1 || \
	  { tail -n 5 $(BUILD)/venv_install.log; exit 1; }
	@touch $@

# ----------------------------------------------------------------------------
# Elab: synthesis reads each build for latches, loops and bad drivers
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/results $(BUILD)/elab
	@: > $(BUILD)/results/elab.txt
	@for top in $(BUILDS); do \
	  if (cd $(BUILD)/elab && $(ELAB_RUN) $(ROOT)/rtl/$$top.f $$top > $$top.log 2>&1); then \
	    echo "PASS elab.$$top" >> $(BUILD)/results/elab.txt; \
	  else \
	    echo "FAIL elab.$$top" >> $(BUILD)/results/elab.txt; \
	    grep -E "ERROR|Warning" $(BUILD)/elab/$$top.log | head -n 20; \
	  fi; \
	done
	@cat $(BUILD)/results/elab.txt
	@! grep -q ^FAIL $(BUILD)/results/elab.txt

# ----------------------------------------------------------------------------
# Coverage: line, branch and cover points of the Verilator runs of make test
# ----------------------------------------------------------------------------
coverage:
	@python3 $(ROOT)/dv/coverage/report.py $(BUILD)/test $(BUILD)/coverage \
	  $(BUILD)/results/coverage.txt

# ----------------------------------------------------------------------------
# Formal: property proofs of the units
# ----------------------------------------------------------------------------
# One proof for every four cores, because CI runs them beside make test
FORMAL_JOBS := $(shell echo $$(( $(JOBS) / 4 > 0 ? $(JOBS) / 4 : 1 )))

formal:
	@$(ROOT)/dv/formal/run.sh $(BUILD)/formal $(FORMAL_JOBS)

# ----------------------------------------------------------------------------
# Protocol models (outside CI)
# ----------------------------------------------------------------------------
model:
	@$(ROOT)/dv/murphi/run.sh $(BUILD)/murphi

# ----------------------------------------------------------------------------
# Planted faults on copies of the RTL
# ----------------------------------------------------------------------------
# CI runs them beside make test, so they take half the cores to bound memory
MUTANT_JOBS := $(shell echo $$(( $(JOBS) / (2 * $(SIM_CORES)) > 0 ? $(JOBS) / (2 * $(SIM_CORES)) : 1 )))

mutants:
	@$(ROOT)/dv/mutants/run.sh $(BUILD)/mutants $(MUTANT_JOBS) $(SIM_RUN)

clean:
	rm -rf $(BUILD)
