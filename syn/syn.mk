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
# reduced jx_top is past 40,000 cells. The input and middle buffers are left
# out of the default list, because the detailed routing of the middle buffer
# with its 39 macros peaked at 13.9 GB, which this machine has free only
# with no other work beside it.
PNR_SIZE    ?= reduced
PNR_UNITS   ?= jx_slot_timer jx_matcher jx_copy_sel jx_group_table jx_ingress \
               jx_ctrl jx_egress jx_output jx_alloc jx_cong

ORFS_BASE = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_BUILD)
ORFS      = $(ORFS_BASE) NUM_CORES=$(SYN_CORES)

SYN_RESULTS = $(SYN_BUILD)/results/asap7/$(SYN_TOP)_$(SYN_SIZE)/base

# Units synthesized on their own for the netlists of the whole jx_top
JX_UNITS    := jx_slot_timer jx_ctrl jx_group_table jx_cong jx_ingress jx_ibm \
               jx_copy_sel jx_alloc jx_matcher jx_mid_buf jx_output jx_egress

# $(call join_netlist,parts,netlist) joins the unit netlists and jx_top,
# synthesized with the units as black boxes, into one hierarchical netlist.
# The black boxes keep the units' local parameters on their instances, which
# the flat unit netlists do not declare, so they are removed. It fails on a
# missing part and on a module set other than the units and jx_top, and the
# netlist is written only when the checks pass.
define join_netlist
for part in $(1); do \
   test -s $$part || { echo "no netlist at $$part"; exit 1; }; \
 done; \
 perl -ne 'if (/^(\s*jx_\w+) #\($$/) { print "$$1\n"; $$skip = 1; next } if ($$skip) { next unless s/^\s*\) /  /; $$skip = 0 } print' \
   $(1) > $(2).part || exit 1; \
 defined="$$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' $(2).part | sort | xargs)"; \
 expected="$$(echo $(JX_UNITS) jx_top | tr ' ' '\n' | sort | xargs)"; \
 [ "$$defined" = "$$expected" ] || { echo "$(2) defines: $$defined"; echo "expected: $$expected"; exit 1; }; \
 mv $(2).part $(2)
endef

.PHONY: synth synth-top pnr pnr-report

# ----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# ----------------------------------------------------------------------------
# The target fails on negative slack, on a nonempty budget list, and when
# the timing run stops early or leaves a report line out. Beside each netlist,
# <design>_rtl.txt records the digest of the sources it was made from, so
# that synth-top can tell whether the netlist may be reused.
SYN_TAG     = $(SYN_BUILD)/$(SYN_TOP)_$(SYN_SIZE)

# Synthesis takes only the clock period from the SDC, so the port delays
# are left out of the digest.
# $(call syn_digest,module,hierarchical,black boxes[,size]), size SYN_SIZE if not given
syn_digest = { python3 syn/rtl_digest.py --filelist rtl/jx_$(or $(4),$(SYN_SIZE)).f --top $(1) syn/config.mk && \
               echo "clock period $$(sed -n 's/^set clk_period *//p' syn/constraints.sdc)" && \
               echo "options SYNTH_HIERARCHICAL=$(2) SYNTH_BLACKBOXES=$(3)"; }

# $(call synth_part,work folder,size) defines the shell function
# synth_part design nickname blackboxes, which synthesizes one part of a
# hierarchical netlist into <work folder>/results/asap7/<nickname>. A part
# whose source digest is unchanged is reused. A changed part is cleaned
# first, because the flow's own make rules would otherwise keep a stale
# netlist, and its digest is written only after its synthesis succeeds.
define synth_part
synth_part() { \
   design=$$1; \
   nickname=$$2; \
   blackboxes=$$3; \
   tag=$(1)/$$nickname; \
   netlist=$(1)/results/asap7/$$nickname/base/1_2_yosys.v; \
   $(call syn_digest,$$design,0,$$blackboxes,$(2)) > $${tag}_rtl.next || return 1; \
   if [ -s $$netlist ] && cmp -s $${tag}_rtl.next $${tag}_rtl.txt; then \
     echo "=== reuse $$nickname"; rm -f $${tag}_rtl.next; return 0; \
   fi; \
   echo "=== synth $$nickname"; \
   rm -f $${tag}_rtl.txt; \
   begin=$$(date +%s); \
   orfs_part() { \
     $(ORFS) WORK_HOME=$(1) JX_SIZE=$(2) DESIGN_NAME=$$design DESIGN_NICKNAME=$$nickname \
       SYNTH_HIERARCHICAL=0 SYNTH_BLACKBOXES="$$blackboxes" "$$@"; \
   }; \
   orfs_part clean_synth > $${tag}_synth.log 2>&1 && \
   orfs_part $$netlist >> $${tag}_synth.log 2>&1 || \
     { tail -20 $${tag}_synth.log; return 1; }; \
   mv $${tag}_rtl.next $${tag}_rtl.txt; \
   echo "=== $$nickname done in $$(( $$(date +%s) - begin )) s"; \
 }
endef

SYN_REPORT_LINES := "worst setup slack" "total negative slack" "worst hold slack" \
                    "cells " "macros " "budget list" "false-path list"

synth:
	@mkdir -p $(SYN_BUILD)
	@rm -f $(SYN_TAG)_slack.txt $(SYN_TAG)_budget.txt $(SYN_TAG)_rtl.txt
	@$(call syn_digest,$(SYN_TOP),$(SYN_HIER),) > $(SYN_TAG)_rtl.next
	$(ORFS) JX_SIZE=$(SYN_SIZE) DESIGN_NAME=$(SYN_TOP) SYNTH_HIERARCHICAL=$(SYN_HIER) synth
	@mv $(SYN_TAG)_rtl.next $(SYN_TAG)_rtl.txt
	JX_LIBS="$$($(ORFS) JX_SIZE=$(SYN_SIZE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	JX_NETLIST=$(SYN_RESULTS)/1_2_yosys.v JX_TOP=$(SYN_TOP) \
	JX_SDC=$(CURDIR)/syn/constraints.sdc JX_REPORT_DIR=$(SYN_BUILD) \
	JX_TAG=$(SYN_TOP)_$(SYN_SIZE) \
	  sta -no_init -no_splash -threads $(SYN_CORES) -exit $(CURDIR)/syn/sta.tcl \
	  > $(SYN_TAG)_sta.log 2>&1; \
	  status=$$?; \
	  cat $(SYN_TAG)_sta.log; \
	  for line in $(SYN_REPORT_LINES); do \
	    grep -q "^$$line" $(SYN_TAG)_slack.txt 2>/dev/null || { echo "no '$$line' in $(SYN_TAG)_slack.txt"; status=1; }; \
	  done; \
	  cat $(SYN_TAG)_slack.txt $(SYN_TAG)_budget.txt || status=1; \
	  exit $$status

# ----------------------------------------------------------------------------
# Hierarchical synthesis and timing of the whole jx_top
# ----------------------------------------------------------------------------
# The flat jx_top at full size runs out of memory, so each distinct unit is
# synthesized once on its own and jx_top with the units as black boxes, and
# the netlists are joined. A unit netlist of make synth or of an earlier run
# is reused when its source digest is unchanged. The joined netlist is timed
# with constraints_top.sdc, which sets delays at the ports of jx_top only.
#
# The release of the core reset is timed from its synchronizer to the unit
# reset stage of jx_top with a full cycle, from each stage flop to the rst
# input of its unit against the input delay of the unit runs, and on to
# every flop behind it. Its paths to the reset-gated valid and ready outputs
# are reported on a line of their own and not counted, because
# constraints.sdc declares them false. Its paths through the gated valid and
# ready inputs of the ingress and egress units have two cycles and are also
# reported on a line of their own. The target fails on negative slack,
# the release included, on a part that does not synthesize, on a netlist
# that does not link and on a missing report line. The timing run is limited
# to SYN_STA_MEM_GB of virtual memory, so that on the shared machine it stops
# instead of swapping. The full-size run peaks near 9.7 GB, so it needs that
# much memory free.
SYN_STA_MEM_GB ?= 12
TOP_NAME     = jx_top_$(SYN_SIZE)_hier
TOP_TAG      = $(SYN_BUILD)/$(TOP_NAME)
TOP_PARTS    = $(JX_UNITS:%=%_$(SYN_SIZE)) jx_top_$(SYN_SIZE)_shell
TOP_REPORT_LINES := "clk   worst setup slack" "clk   total negative slack" \
                    "clk   failing endpoints" \
                    "pclk  worst setup slack" "pclk  total negative slack" \
                    "pclk  failing endpoints" \
                    "rst   release to stage flops" "rst   released net" \
                    "rst   release to unit inputs" "rst   stage flops" \
                    "rst   release to reset-gated outputs" \
                    "rst   release to reset-gated unit inputs" \
                    "rst   release worst setup slack" "rst   release failing endpoints" \
                    "cells " "macros " "sta peak memory" "sta run time"

synth-top:
	@mkdir -p $(SYN_BUILD)
	@rm -f $(TOP_TAG).v $(TOP_TAG)_slack.txt $(TOP_TAG)_worst.txt $(TOP_TAG)_time.txt
	@$(call synth_part,$(SYN_BUILD),$(SYN_SIZE)); \
	 for unit in $(JX_UNITS); do \
	   synth_part $$unit $${unit}_$(SYN_SIZE) "" || exit 1; \
	 done; \
	 synth_part jx_top jx_top_$(SYN_SIZE)_shell "$(JX_UNITS)" || exit 1
	@$(call join_netlist,$(foreach part,$(TOP_PARTS),$(SYN_BUILD)/results/asap7/$(part)/base/1_2_yosys.v),$(TOP_TAG).v)
	@for part in $(TOP_PARTS); do \
	   log=$(SYN_BUILD)/logs/asap7/$$part/base/1_2_yosys.log; \
	   printf "%-28s %s\n" $$part "$$(grep -h '^Elapsed time' $$log | tail -1)"; \
	 done | tee $(TOP_TAG)_synth.txt
	@JX_LIBS="$$($(ORFS) JX_SIZE=$(SYN_SIZE) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	 JX_NETLIST=$(TOP_TAG).v JX_TOP=jx_top \
	 JX_SDC=$(CURDIR)/syn/constraints_top.sdc JX_REPORT_DIR=$(SYN_BUILD) JX_TAG=$(TOP_NAME) \
	 bash -c "ulimit -v $$(( $(SYN_STA_MEM_GB) * 1048576 )) && \
	   exec /usr/bin/time -v -o $(TOP_TAG)_time.txt \
	   sta -no_init -no_splash -threads $(SYN_CORES) -exit $(CURDIR)/syn/sta_top.tcl" \
	   > $(TOP_TAG)_sta.log 2>&1; \
	 status=$$?; \
	 cat $(TOP_TAG)_sta.log; \
	 if grep -q 'not found' $(TOP_TAG)_sta.log; then echo "unlinked ports or cells in $(TOP_TAG).v"; status=1; fi; \
	 if grep -qE 'bad_alloc|terminate called' $(TOP_TAG)_sta.log; then echo "timing run stopped at the limit of $(SYN_STA_MEM_GB) GB (SYN_STA_MEM_GB)"; fi; \
	 peak=$$(sed -n 's/^\s*Maximum resident set size (kbytes): //p' $(TOP_TAG)_time.txt); \
	 took=$$(sed -n 's/^\s*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' $(TOP_TAG)_time.txt); \
	 if [ -n "$$peak" ]; then echo "sta peak memory $$((peak / 1024)) MB" >> $(TOP_TAG)_slack.txt; fi; \
	 if [ -n "$$took" ]; then echo "sta run time $$took" >> $(TOP_TAG)_slack.txt; fi; \
	 for line in $(TOP_REPORT_LINES); do \
	   grep -q "^$$line" $(TOP_TAG)_slack.txt 2>/dev/null || { echo "no '$$line' in $(TOP_TAG)_slack.txt"; status=1; }; \
	 done; \
	 [ -s $(TOP_TAG)_worst.txt ] || { echo "no $(TOP_TAG)_worst.txt"; status=1; }; \
	 cat $(TOP_TAG)_slack.txt $(TOP_TAG)_worst.txt 2>/dev/null; \
	 exit $$status

# ----------------------------------------------------------------------------
# Layout with the stock flow
# ----------------------------------------------------------------------------
# Every unit is laid out even if an earlier one fails, and the target fails
# if any unit misses a sign-off figure. Each layout starts from a clean work
# folder unless PNR_CLEAN=0, and <design>_pnr_rtl.txt records the digest of
# the sources, the flow configuration and the constraints it was made from.
# The digest is written only when the flow reaches its end. Every layout
# starts a new pnr_<unit>.log. With PNR_CLEAN=0 the previous log is kept as
# pnr_<unit>.log.old, because the flow resumes from its earlier steps.
PNR_CLEAN        ?= 1
PNR_REPORT_UNITS ?= jx_slot_timer jx_matcher jx_group_table jx_ctrl jx_copy_sel jx_cong \
                    jx_ingress jx_mid_buf jx_ibm jx_output jx_egress jx_alloc

# The digest takes the unit's own settings and every file under syn/ that
# they name, and it fails when a named file is missing. It runs in a
# subshell, so that a failure ends only the digest.
pnr_digest = ( named="$$(grep -oE '(^|[^A-Za-z0-9_])syn/[A-Za-z0-9_./-]+' syn/config_$(1).mk 2>/dev/null | \
                         sed 's|^[^s]||; s|\.*$$||' | sort -u)"; \
               for file in $$named; do \
                 test -f $$file || { echo "syn/config_$(1).mk names $$file, which does not exist" >&2; exit 1; }; \
               done; \
               python3 syn/rtl_digest.py --filelist rtl/jx_$(PNR_SIZE).f --top $(1) \
                 syn/config.mk $$(ls syn/config_$(1).mk 2>/dev/null) $$named \
                 syn/constraints.sdc syn/signoff.tcl )

pnr:
	@mkdir -p $(SYN_BUILD)
	@status=0; \
	 for unit in $(PNR_UNITS); do \
	   echo "=== layout $$unit"; \
	   tag=$(SYN_BUILD)/$${unit}_$(PNR_SIZE)_pnr_rtl; \
	   rm -f $$tag.txt; \
	   $(call pnr_digest,$$unit) > $$tag.next || { status=1; continue; }; \
	   orfs_unit() { $(ORFS_BASE) NUM_CORES=$(PNR_CORES) JX_SIZE=$(PNR_SIZE) DESIGN_NAME=$$unit "$$@"; }; \
	   log=$(SYN_BUILD)/pnr_$$unit.log; \
	   if [ "$(PNR_CLEAN)" = 1 ]; then rm -f $$log.old; orfs_unit clean_all > $$log 2>&1; \
	   else if [ -e $$log ]; then mv -f $$log $$log.old; fi; : > $$log; fi; \
	   if orfs_unit >> $$log 2>&1; then mv $$tag.next $$tag.txt; \
	   else echo "flow failed, see $$log"; tail -5 $$log; fi; \
	   python3 syn/pnr_report.py --work $(SYN_BUILD) --design $${unit}_$(PNR_SIZE) || status=1; \
	 done; \
	 exit $$status

# Every unit gets its row. A row fails when a figure misses, when a report
# or its digest is missing, or when the sources have changed since it was
# laid out.
pnr-report:
	@status=0; \
	 for unit in $(PNR_REPORT_UNITS); do \
	   echo "=== $$unit"; \
	   tag=$(SYN_BUILD)/$${unit}_$(PNR_SIZE)_pnr_rtl; \
	   if [ ! -s $$tag.txt ]; then echo "sources: no digest at $$tag.txt"; status=1; \
	   elif $(call pnr_digest,$$unit) | cmp -s - $$tag.txt; then echo "sources: unchanged since layout"; \
	   else echo "sources: changed since layout"; status=1; fi; \
	   python3 syn/pnr_report.py --work $(SYN_BUILD) --design $${unit}_$(PNR_SIZE) || status=1; \
	 done; \
	 exit $$status
