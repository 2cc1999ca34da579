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
	@echo "synth-top : jx_top synthesized unit by unit and timed whole (not in CI)"
	@echo "gate  : netlist tests of the reduced build after synthesis (not in CI)"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# One target per build and tool, so that make -j runs them side by side
BUILDS          := $(basename $(notdir $(FILELISTS)))
LINT_VERILATOR  := $(addprefix lint-verilator-,$(BUILDS))
LINT_SLANG      := $(addprefix lint-slang-,$(BUILDS))
ELAB_BUILDS     := $(addprefix elab-,$(BUILDS))

.PHONY: $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB_BUILDS)

lint: lint-verilator lint-slang

lint-verilator: $(LINT_VERILATOR)

lint-slang: $(LINT_SLANG)

$(LINT_VERILATOR): lint-verilator-%:
	@echo "verilator -Wall rtl/$*.f"
	@verilator --lint-only -Wall $(LINT_WAIVERS) -f rtl/$*.f --top-module jx_top

$(LINT_SLANG): lint-slang-%:
	@echo "slang rtl/$*.f"
	@slang -f rtl/$*.f --top jx_top --error-limit 20 -Werror

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab: $(ELAB_BUILDS)

$(ELAB_BUILDS): elab-%:
	@mkdir -p build/elab
	@echo "yosys elab rtl/$*.f"
	@JX_FILELIST=rtl/$*.f yosys -q -l build/elab/$*.log -c syn/elab.tcl > /dev/null || \
	  { grep -iE "error|warning" build/elab/$*.log | head -20; exit 1; }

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

# The 16-port top-level runs take longest, so they start at once at normal
# priority. The model, unit and 4-port tests run beside them at a lower one.
TEST_BUILD := build/test
TEST_NICE  ?= 5
TEST_UNITS := model-check copy-sel-check output-test

# The 4-port top-level tests and those of the short-epoch build run beside
# the unit tests, because the long-stall test takes about 20 minutes.
test:
	@mkdir -p $(TEST_BUILD); start=$$(date +%s); \
	 $(MAKE) --no-print-directory tb-test TB_SIZES=16 > $(TEST_BUILD)/top16.log 2>&1 & top16=$$!; \
	 ( nice -n $(TEST_NICE) $(MAKE) --no-print-directory -j 3 model-tests copy-sel-build output-tb egress-tb \
	     $(TB_ROOT)4/Vjx_top $(TB_ROOT)4e/Vjx_top TB_SIZES="4 4e" || exit 1; \
	   nice -n $(TEST_NICE) $(MAKE) --no-print-directory tb-test TB_SIZES="4 4e" > $(TEST_BUILD)/top4.log 2>&1 & \
	   top4=$$!; \
	   status=0; \
	   for t in $(TEST_UNITS); do \
	     echo "=== $$t"; nice -n $(TEST_NICE) $(MAKE) --no-print-directory $$t || status=1; \
	   done; \
	   wait $$top4 || status=1; \
	   echo "=== tb-test (4 ports)"; cat $(TEST_BUILD)/top4.log; \
	   exit $$status ) > $(TEST_BUILD)/rest.log 2>&1 & rest=$$!; \
	 wait $$rest; rest_status=$$?; wait $$top16; top16_status=$$?; \
	 cat $(TEST_BUILD)/rest.log; echo "=== tb-test (16 ports)"; cat $(TEST_BUILD)/top16.log; \
	 echo "test took $$(( $$(date +%s) - start )) s"; \
	 [ $$rest_status -eq 0 ] && [ $$top16_status -eq 0 ]

# ----------------------------------------------------------------------------
# Protocol model (outside CI)
# ----------------------------------------------------------------------------
# jx_order_pipe_lossy2 is jx_order_pipe with a destroyed copy on each input
MURPHI_MODELS := jx_order_msg jx_order_pipe jx_order_pipe_lossy2

build/murphi/jx_order_pipe_lossy2.m: dv/formal/murphi/jx_order_pipe.m
	@mkdir -p build/murphi
	@sed 's/^  LOSSY_IN    : 1;$$/  LOSSY_IN    : 2;/' $< > $@
	@grep -q '^  LOSSY_IN    : 2;$$' $@ || { rm -f $@; echo "no LOSSY_IN constant in $<"; exit 1; }

model: build/murphi/jx_order_pipe_lossy2.m
	@mkdir -p build/murphi
	@for m in $(MURPHI_MODELS); do \
	  src=dv/formal/murphi/$$m.m; \
	  [ -f $$src ] || src=build/murphi/$$m.m; \
	  echo "rumur $$m"; \
	  rumur --deadlock-detection stuck --output build/murphi/$$m.c $$src || exit 1; \
	  gcc -O2 -mcx16 -o build/murphi/$$m build/murphi/$$m.c -lpthread || exit 1; \
	  timeout 300 build/murphi/$$m > build/murphi/$$m.log 2>&1; rc=$$?; \
	  grep -E "states, .* rules fired|error\(s\) found|No error found" build/murphi/$$m.log; \
	  [ $$rc -eq 0 ] || { echo "$$m failed (exit $$rc)"; exit 1; }; \
	done
