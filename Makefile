# ============================================================================
# Makefile : lint, test, elab and model targets of Jiuhua-XBAR
# ============================================================================

SHELL        := /bin/bash
FILELISTS    := rtl/jx_full.f rtl/jx_reduced.f
LINT_WAIVERS := rtl/jx_lint.vlt
export TMPDIR := /tmp

.PHONY: all lint lint-verilator lint-slang elab test model help

all: lint elab test

help:
	@echo "lint  : Verilator -Wall and slang on the full and reduced builds"
	@echo "elab  : Yosys structural checks on the full and reduced builds"
	@echo "test  : model self-tests, unit testbenches and top-level tests"
	@echo "coverage, formal, mutants : coverage, SymbiYosys proofs and mutant runs"
	@echo "model : Murphi models of the ordering and credit protocol (not in CI)"
	@echo "synth, pnr : ASAP7 synthesis and layout (not in CI)"
	@echo "gate  : netlist tests of the reduced build after synthesis (not in CI)"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	@for f in $(FILELISTS); do \
	  echo "verilator -Wall $$f"; \
	  verilator --lint-only -Wall $(LINT_WAIVERS) -f $$f --top-module jx_top || exit 1; \
	done

lint-slang:
	@for f in $(FILELISTS); do \
	  echo "slang $$f"; \
	  slang -f $$f --top jx_top --error-limit 20 -Werror || exit 1; \
	done

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	@mkdir -p build/elab
	@for f in $(FILELISTS); do \
	  name=$$(basename $$f .f); \
	  echo "yosys elab $$f"; \
	  JX_FILELIST=$$f yosys -q -l build/elab/$$name.log -c syn/elab.tcl > /dev/null || \
	    { grep -iE "error|warning" build/elab/$$name.log | head -20; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
include dv/model/model.mk
include dv/unit/copy_sel/copy_sel.mk
include dv/unit/output/output.mk
include dv/tb/tb.mk
include dv/cover/cover.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include syn/syn.mk
include dv/gate/gate.mk

test:
	@status=0; \
	 for t in model-check copy-sel-check output-test tb-test; do \
	   echo "=== $$t"; $(MAKE) --no-print-directory $$t || status=1; \
	 done; \
	 exit $$status

# ----------------------------------------------------------------------------
# Protocol model (outside CI)
# ----------------------------------------------------------------------------
MURPHI_MODELS := jx_order_msg jx_order_pipe

model:
	@mkdir -p build/murphi
	@for m in $(MURPHI_MODELS); do \
	  echo "rumur $$m"; \
	  rumur --deadlock-detection stuck --output build/murphi/$$m.c dv/formal/murphi/$$m.m || exit 1; \
	  gcc -O2 -mcx16 -o build/murphi/$$m build/murphi/$$m.c -lpthread || exit 1; \
	  timeout 300 build/murphi/$$m > build/murphi/$$m.log 2>&1; rc=$$?; \
	  grep -E "states, .* rules fired|error\(s\) found|No error found" build/murphi/$$m.log; \
	  [ $$rc -eq 0 ] || { echo "$$m failed (exit $$rc)"; exit 1; }; \
	done
