# ============================================================================
# mutants.mk : mutant runs of the RTL against the unit and top-level tests
# ============================================================================
# Every row of dv/mutants/mutants.tsv is applied to a copy of rtl/ under
# build/mutants/ and run against the test of that row.

MUTANT_JOBS ?= 8

.PHONY: mutants mutants-record

mutants:
	@MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh

# Same run, then the results are written into the table
mutants-record:
	@MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh --record
