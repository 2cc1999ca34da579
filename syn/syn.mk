# ============================================================================
# syn.mk : synthesis, timing and layout targets on ASAP7
# ============================================================================

FLOW_HOME   ?= /opt/orfs/flow
SYN_BUILD   := $(CURDIR)/build/syn
SYN_CONFIG  := $(CURDIR)/syn/config.mk
SYN_CORES   ?= 4

# synth: full size by default, SYN_TOP may name one unit
SYN_SIZE    ?= full
SYN_TOP     ?= jx_top
# pnr: the reduced build is laid out, the full size is only synthesized
PNR_SIZE    ?= reduced

ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
       DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES)

SYN_RESULTS = $(SYN_BUILD)/results/asap7/$(SYN_TOP)_$(SYN_SIZE)/base

.PHONY: synth pnr

# ----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# ----------------------------------------------------------------------------
synth:
	@mkdir -p $(SYN_BUILD)
	$(ORFS) JX_SIZE=$(SYN_SIZE) DESIGN_NAME=$(SYN_TOP) synth
	JX_LIBS="$$($(ORFS) JX_SIZE=$(SYN_SIZE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	JX_NETLIST=$(SYN_RESULTS)/1_2_yosys.v JX_TOP=$(SYN_TOP) \
	JX_SDC=$(CURDIR)/syn/constraints.sdc JX_REPORT_DIR=$(SYN_BUILD) \
	JX_TAG=$(SYN_TOP)_$(SYN_SIZE) \
	  sta -no_init -no_splash -threads $(SYN_CORES) -exit $(CURDIR)/syn/sta.tcl \
	  | tee $(SYN_BUILD)/$(SYN_TOP)_$(SYN_SIZE)_sta.log
	@cat $(SYN_BUILD)/$(SYN_TOP)_$(SYN_SIZE)_slack.txt

# ----------------------------------------------------------------------------
# Layout with the stock flow
# ----------------------------------------------------------------------------
pnr:
	@mkdir -p $(SYN_BUILD)
	$(ORFS) JX_SIZE=$(PNR_SIZE)
