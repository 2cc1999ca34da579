# ============================================================================
# syn.mk : synthesis, timing and layout targets on ASAP7
# ============================================================================

FLOW_HOME   ?= /opt/orfs/flow
SYN_BUILD   := $(CURDIR)/build/syn
SYN_CONFIG  := $(CURDIR)/syn/config.mk
SYN_CORES   ?= 4
# The detailed router holds one routing worker per thread, and its memory
# and run time suffer when its threads wait for cores taken by other jobs
PNR_CORES   ?= 3

# synth: full size by default, SYN_TOP may name one unit
SYN_SIZE    ?= full
SYN_TOP     ?= jx_top
# SYN_HIER=1 keeps the unit hierarchy, so each per-port unit is mapped once
SYN_HIER    ?= 0
# pnr: the reduced build is laid out unit by unit, because the whole
# reduced jx_top is past 40,000 cells. The input buffer (about 64,000 cells
# per port) and the middle buffer (about 50,000) are left out of the default
# list, because neither fits in this machine's memory beside other work.
PNR_SIZE    ?= reduced
PNR_UNITS   ?= jx_slot_timer jx_matcher jx_copy_sel jx_group_table jx_ingress \
               jx_ctrl jx_egress jx_output jx_alloc jx_cong

ORFS_BASE = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD)
ORFS      = $(ORFS_BASE) NUM_CORES=$(SYN_CORES)

SYN_RESULTS = $(SYN_BUILD)/results/asap7/$(SYN_TOP)_$(SYN_SIZE)/base

.PHONY: synth pnr pnr-report

# ----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# ----------------------------------------------------------------------------
# The target fails on negative slack, on a nonempty budget list, and when
# the timing run stops early or leaves no report.
SYN_TAG     = $(SYN_BUILD)/$(SYN_TOP)_$(SYN_SIZE)

synth:
	@mkdir -p $(SYN_BUILD)
	@rm -f $(SYN_TAG)_slack.txt $(SYN_TAG)_budget.txt
	$(ORFS) JX_SIZE=$(SYN_SIZE) DESIGN_NAME=$(SYN_TOP) SYNTH_HIERARCHICAL=$(SYN_HIER) synth
	JX_LIBS="$$($(ORFS) JX_SIZE=$(SYN_SIZE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	JX_NETLIST=$(SYN_RESULTS)/1_2_yosys.v JX_TOP=$(SYN_TOP) \
	JX_SDC=$(CURDIR)/syn/constraints.sdc JX_REPORT_DIR=$(SYN_BUILD) \
	JX_TAG=$(SYN_TOP)_$(SYN_SIZE) \
	  sta -no_init -no_splash -threads $(SYN_CORES) -exit $(CURDIR)/syn/sta.tcl \
	  > $(SYN_TAG)_sta.log 2>&1; \
	  status=$$?; \
	  cat $(SYN_TAG)_sta.log; \
	  cat $(SYN_TAG)_slack.txt $(SYN_TAG)_budget.txt || status=1; \
	  exit $$status

# ----------------------------------------------------------------------------
# Layout with the stock flow
# ----------------------------------------------------------------------------
# Every unit is laid out even if an earlier one fails, and the target fails
# if any unit misses a sign-off figure.
pnr:
	@mkdir -p $(SYN_BUILD)
	@status=0; \
	 for unit in $(PNR_UNITS); do \
	   echo "=== layout $$unit"; \
	   $(ORFS_BASE) NUM_CORES=$(PNR_CORES) JX_SIZE=$(PNR_SIZE) DESIGN_NAME=$$unit \
	     > $(SYN_BUILD)/pnr_$$unit.log 2>&1 || \
	     { echo "flow failed, see $(SYN_BUILD)/pnr_$$unit.log"; tail -5 $(SYN_BUILD)/pnr_$$unit.log; }; \
	   python3 syn/pnr_report.py --work $(SYN_BUILD) --design $${unit}_$(PNR_SIZE) || status=1; \
	 done; \
	 exit $$status

pnr-report:
	@status=0; \
	 for unit in $(PNR_UNITS); do \
	   echo "=== $$unit"; \
	   python3 syn/pnr_report.py --work $(SYN_BUILD) --design $${unit}_$(PNR_SIZE) || status=1; \
	 done; \
	 exit $$status
