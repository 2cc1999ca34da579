# ============================================================================
# mutants.mk : mutant runs of the RTL against the unit and top-level tests
# ============================================================================
# Every row of dv/mutants/mutants.tsv is applied to a copy of rtl/ under
# build/mutants/ and run against the test of that row. MUTANT_ARGS takes
# --killed-only or a list of row IDs.

MUTANT_JOBS ?= 2
MUTANT_ARGS ?=

.PHONY: mutants mutants-record

mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh $(MUTANT_ARGS)

# Same run, then the results are written into the table
mutants-record:
	@MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh --record $(MUTANT_ARGS)
