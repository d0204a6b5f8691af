# =============================================================================
# Makefile : lint, elaboration, tests and synthesis of Rabaul-LCC
# =============================================================================

BUILDS    ?= 255_239 255_223
BUILD_DIR ?= build
PYTHON    ?= python3
SHELL     := /bin/bash

.PHONY: all lint elab test synth clean

all: lint elab test

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@for b in $(BUILDS); do \
	  echo "lint verilator rbl_lcc_$$b"; \
	  verilator --lint-only -Wall --timing -Irtl -F rtl/rbl_lcc_$$b.f rtl/verilator_waivers.vlt \
	    --top-module rbl_lcc_$$b || exit 1; \
	  echo "lint slang rbl_lcc_$$b"; \
	  slang -q --std=latest -F rtl/rbl_lcc_$$b.f --top rbl_lcc_$$b || exit 1; \
	done

# -----------------------------------------------------------------------------
# Elaboration checks
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for b in $(BUILDS); do \
	  echo "elab yosys rbl_lcc_$$b"; \
	  yosys -q -l $(BUILD_DIR)/elab/rbl_lcc_$$b.log -s syn/elab.ys \
	    -p "read_slang -D SYNTHESIS -F rtl/rbl_lcc_$$b.f --top rbl_lcc_$$b" \
	    -p "tcl syn/elab_check.tcl" || exit 1; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test:
	$(PYTHON) dv/run_tests.py --build-dir $(BUILD_DIR)/test $(TEST_ARGS)

clean:
	rm -rf $(BUILD_DIR)
