# ============================================================================
# gate.mk : netlist tests of the reduced build
# ============================================================================

GATE_BUILD   ?= build/gate
GATE_PORTS   ?= 4
GATE_SYN     := $(CURDIR)/$(GATE_BUILD)/syn
GATE_NETLIST ?= $(GATE_BUILD)/jx_top_$(PNR_SIZE).v
# Top-level tests whose checks all run on the ports alone
GATE_TESTS   ?= unicast multicast broadcast bcast_vs_unicast errors random_mixed credit_exhaust \
                core_reset apb_reset tput_uniform tput_two_ports bcast_skew group_commit ecc_kill \
                ecc_log commit_lookups reset_ports ecc_arrays ib_desc_loss ib_desc_fatal link_fatal \
                inject_refused mb_free_fatal
GATE_SEED    ?= 7

# ----------------------------------------------------------------------------
# Cell and RAM models
# ----------------------------------------------------------------------------
GATE_CELL_DIR  := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_COMB      := $(addprefix $(GATE_CELL_DIR)/,asap7sc7p5t_AO_RVT_TT_201020.v \
                  asap7sc7p5t_INVBUF_RVT_TT_201020.v asap7sc7p5t_OA_RVT_TT_201020.v \
                  asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATE_SEQ_VLT   := $(GATE_CELL_DIR)/dff.v dv/gate/jx_gate_cells.v
GATE_SEQ_IVL   := $(GATE_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(GATE_CELL_DIR)/empty.v
GATE_RAMS      := syn/fakeram7_128x64.v syn/fakeram7_2048x39.v syn/fakeregfile_128x64.v
GATE_RAM_MODS  := $(basename $(notdir $(GATE_RAMS)))
# Access rule of the register-file macros, bound to every instance. The
# fakeram7 rules need X and run in gate-reset only.
GATE_CHECKS    := dv/gate/jx_gate_regfile_check.v

# ----------------------------------------------------------------------------
# Hierarchical netlist
# ----------------------------------------------------------------------------
# The flat synthesis of the reduced jx_top does not finish, so each unit is
# synthesized on its own and jx_top is synthesized with the units as black
# boxes. The netlist is their join (join_netlist of syn/syn.mk), with one
# module per unit.
#
# As in synth-top, <design>_reduced_rtl.txt beside each part records its
# source digest (syn_digest of syn/syn.mk), and a part whose digest is
# unchanged is reused. The digest is written only after a synthesis
# succeeds, and a changed part is cleaned first, because the flow's own
# make rules would otherwise keep a stale netlist.
GATE_UNITS   := $(JX_UNITS)
GATE_PARTS   := $(foreach m,$(GATE_UNITS) jx_top,$(GATE_SYN)/results/asap7/$(m)_$(PNR_SIZE)/base/1_2_yosys.v)

.PHONY: gate-netlist

gate-netlist:
	@mkdir -p $(GATE_SYN)
	@rm -f $(GATE_NETLIST)
	@$(call synth_part,$(GATE_SYN),$(PNR_SIZE)); \
	 for unit in $(GATE_UNITS); do \
	   synth_part $$unit $${unit}_$(PNR_SIZE) "" || exit 1; \
	 done; \
	 synth_part jx_top jx_top_$(PNR_SIZE) "$(GATE_UNITS)" || exit 1
	@$(call join_netlist,$(GATE_PARTS),$(GATE_NETLIST).joined)
	@for ram in $(GATE_RAM_MODS); do \
	   count=$$(grep -c "^ *$$ram " $(GATE_NETLIST).joined); \
	   [ "$$count" -gt 0 ] || { echo "no $$ram instance in the netlist, but its model is in GATE_RAMS"; exit 1; }; \
	   echo "$$ram: $$count instances"; \
	 done
	mv $(GATE_NETLIST).joined $(GATE_NETLIST)
	@awk -f dv/gate/gate_cells.awk $(GATE_NETLIST) | sort

# A missing netlist fails the netlist tests instead of starting a synthesis
$(GATE_NETLIST):
	@echo "no netlist at $@, run make gate-netlist first"; exit 1

# ----------------------------------------------------------------------------
# Top-level harness on the netlist
# ----------------------------------------------------------------------------
# The netlist has no internal signals, so the scheduling monitor and the
# bound checkers are left out and the harness runs on its ports alone.
#
# Every unit is verilated on its own as a hierarchical block, and each per-port
# unit is compiled once for its four instances. Verilator's inlining of the
# cell instances grows much faster than the cell count (see gate-profile), so
# the 480,000 cells of the whole netlist are never inlined into one module.
# The top-level run verilates the blocks one after another and stays resident
# at 3.3 GB meanwhile, and each block's run reads the whole netlist again, so
# no --build is given. The C++ is compiled by a separate make after that run
# has exited, at -O1, which takes about half the time of -O2.
GATE_SRCS    := $(TB_SRCS) dv/gate/jx_gate_observe.cpp
GATE_VLT     := $(GATE_BUILD)/jx_gate_hier.vlt
GATE_VBASE   := --verilate-jobs 1 --output-split-cfuncs 3000 -O2 --assert --x-initial unique \
                --x-assign unique --timescale 1ns/10ps -Wno-fatal -Wno-lint -Wno-style \
                -Wno-SPECIFYIGN -Werror-MODDUP
GATE_VFLAGS  := --cc --exe --hierarchical $(GATE_VBASE) --top-module jx_top
GATE_JOBS    ?= 2
GATE_CFLAGS  := -std=c++17 -O1 -I$(CURDIR)/dv/tb -I$(CURDIR)/$(TB_MODEL_DIR) \
                -DJX_PORTS=$(GATE_PORTS) -DJX_TB_PORT_ONLY -DJX_HAVE_SEL_MODEL -DJX_HAVE_SWITCH_MODEL

# The same harness on the reduced RTL, to tell a netlist failure from a
# harness failure
GATE_RTL_BUILD ?= $(GATE_BUILD)-rtl

# Runs GATE_TESTS on one build folder, one log per test
gate_run = status=0; \
  for t in $(GATE_TESTS); do \
    begin=$$(date +%s); \
    $(1)/Vjx_top +test=$$t $(TB_RUNFLAGS) > $(1)/$$t.log 2>&1; rc=$$?; \
    took=$$(( $$(date +%s) - begin )); \
    if [ $$rc -eq 0 ]; then echo "PASS $$t ($$took s)"; \
    else echo "FAIL $$t ($$took s)"; tail -20 $(1)/$$t.log; status=1; fi; \
  done; \
  exit $$status

.PHONY: gate gate-tb gate-rtl gate-reset

gate: gate-tb gate-reset

$(GATE_VLT):
	mkdir -p $(@D)
	{ echo '`verilator_config'; for unit in $(GATE_UNITS); do echo "hier_block -module \"$$unit\""; done; } > $@

# The build is redone when its Verilog file list or flags change, not only
# when a file is newer than the binary
GATE_VFILES  := $(GATE_VLT) $(GATE_COMB) $(GATE_SEQ_VLT) $(GATE_RAMS) $(GATE_CHECKS) $(GATE_NETLIST)
GATE_STAMP   := $(GATE_BUILD)/build.args

.PHONY: gate-force

gate-force: ;

$(GATE_STAMP): gate-force
	@mkdir -p $(@D)
	@echo '$(GATE_VFLAGS) $(GATE_VFILES) $(GATE_CFLAGS)' > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

$(GATE_BUILD)/Vjx_top: $(GATE_STAMP) $(GATE_VFILES) $(GATE_SRCS) $(TB_HDRS) $(TB_MODEL_CPP)
	mkdir -p $(GATE_BUILD)
	nice verilator $(GATE_VFLAGS) $(GATE_VFILES) \
	  $(addprefix $(CURDIR)/,$(GATE_SRCS) $(TB_MODEL_CPP)) \
	  -CFLAGS "$(GATE_CFLAGS)" --Mdir $(GATE_BUILD)/obj -o $(CURDIR)/$(GATE_BUILD)/Vjx_top \
	  > $(GATE_BUILD)/build.log 2>&1 || (tail -40 $(GATE_BUILD)/build.log; exit 1)
	nice $(MAKE) -C $(GATE_BUILD)/obj -f Vjx_top_hier.mk -j $(GATE_JOBS) hier_build \
	  >> $(GATE_BUILD)/build.log 2>&1 || (tail -40 $(GATE_BUILD)/build.log; exit 1)

$(GATE_RTL_BUILD)/Vjx_top: $(GATE_SRCS) $(TB_HDRS) $(TB_MODEL_CPP) $(wildcard rtl/*.v rtl/*.vh) $(TB_RTL_F_$(GATE_PORTS))
	mkdir -p $(GATE_RTL_BUILD)
	nice verilator $(TB_VFLAGS) -f $(TB_RTL_F_$(GATE_PORTS)) \
	  $(addprefix $(CURDIR)/,$(GATE_SRCS) $(TB_MODEL_CPP)) \
	  -CFLAGS "$(GATE_CFLAGS)" --Mdir $(GATE_RTL_BUILD)/obj -o $(CURDIR)/$(GATE_RTL_BUILD)/Vjx_top \
	  > $(GATE_RTL_BUILD)/build.log 2>&1 || (tail -40 $(GATE_RTL_BUILD)/build.log; exit 1)

gate-tb: $(GATE_BUILD)/Vjx_top
	@$(call gate_run,$(GATE_BUILD))

gate-rtl: $(GATE_RTL_BUILD)/Vjx_top
	@$(call gate_run,$(GATE_RTL_BUILD))

# A copy of the netlist with bit 7 of the egress data inverted on every port,
# which unicast must fail with a data mismatch. The bit is renamed to an
# implicit net throughout jx_egress, so the fault does not depend on the cell
# type, and the unit's own readers of its registered output (the hold path of
# the output flop) still see the true value.
GATE_FAULT_BUILD ?= $(GATE_BUILD)-fault
GATE_FAULT_NET   := $(GATE_FAULT_BUILD)/jx_top_$(PNR_SIZE).v

GATE_FAULT_PERL  := if (/^module jx_egress\b/) { $$in = 1 } \
                    if ($$in && /\.(Y|Q)\(m_axis_tdata\[7\]\)/) { $$hit = 1 } \
                    if ($$in) { s/(?<![\\\w])m_axis_tdata\[7\](?![\w\$$])/fault_tdata_7/g } \
                    if ($$in && /^endmodule/) { print "  assign m_axis_tdata[7] = ~fault_tdata_7;\n"; $$in = 0 } \
                    END { exit !$$hit }

.PHONY: gate-fault

$(GATE_FAULT_NET): $(GATE_NETLIST)
	mkdir -p $(@D)
	perl -pe '$(GATE_FAULT_PERL)' $< > $@ || { rm -f $@; echo "no driver of m_axis_tdata[7] in jx_egress"; exit 1; }

gate-fault: $(GATE_FAULT_NET)
	@$(MAKE) --no-print-directory GATE_BUILD=$(GATE_FAULT_BUILD) GATE_NETLIST=$(GATE_FAULT_NET) \
	   $(GATE_FAULT_BUILD)/Vjx_top
	@if $(GATE_FAULT_BUILD)/Vjx_top +test=unicast $(TB_RUNFLAGS) > $(GATE_FAULT_BUILD)/unicast.log 2>&1; then \
	   echo "FAIL unicast passed on the faulty netlist"; exit 1; fi
	@grep -m1 'data differs' $(GATE_FAULT_BUILD)/unicast.log || { tail -5 $(GATE_FAULT_BUILD)/unicast.log; exit 1; }
	@echo "PASS unicast fails on the faulty netlist"

# Verilator stage times of one unit netlist, longest first:
# make gate-profile GATE_UNIT=jx_ibm
GATE_UNIT    ?= jx_ctrl
GATE_PROFILE := $(GATE_BUILD)/profile/$(GATE_UNIT)

.PHONY: gate-profile

gate-profile: $(GATE_SYN)/results/asap7/$(GATE_UNIT)_$(PNR_SIZE)/base/1_2_yosys.v $(GATE_SEQ_VLT) $(GATE_RAMS)
	mkdir -p $(GATE_PROFILE)
	nice verilator --cc --stats $(GATE_VBASE) \
	  --top-module $(GATE_UNIT) $(GATE_COMB) $(GATE_SEQ_VLT) $(GATE_RAMS) $< --Mdir $(GATE_PROFILE) \
	  > $(GATE_PROFILE)/verilator.log 2>&1 || (tail -20 $(GATE_PROFILE)/verilator.log; exit 1)
	@echo "$(GATE_UNIT): $$(grep -c '_ASAP7_75t_R ' $<) cells"
	@grep 'Stage, Elapsed' $(GATE_PROFILE)/V$(GATE_UNIT)__stats.txt | awk '{ print $$NF, $$(NF-1) }' | sort -g -r | head -6

# ----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# ----------------------------------------------------------------------------
# Icarus has no bind, so each RAM model is copied into the build folder with
# its access checker placed inside, and the checkers start with the
# testbench's output checks late in reset. Before the netlist is compiled,
# the checkers run on a small case with one violation of each rule, and
# must report exactly these four.
GATE_IVL_DIR    := $(GATE_BUILD)/ivl
GATE_IVL_RAMS   := $(addprefix $(GATE_IVL_DIR)/,$(notdir $(GATE_RAMS)))
GATE_IVL_CHECKS := dv/gate/jx_gate_regfile_check.v dv/gate/jx_gate_sram_check.v
GATE_IVL_FLAGS  := -g2012 -DJX_GATE_PORTS=$(GATE_PORTS)
GATE_SELFTEST   := dv/gate/jx_gate_check_selftest_tb.v
GATE_FIRES      := "register-file read of address 9 while it is written" \
                   "fakeram enable unknown" \
                   "fakeram write enable unknown while enabled" \
                   "fakeram address"

$(GATE_IVL_DIR)/%.v: syn/%.v dv/gate/gate_ivl_model.awk
	mkdir -p $(@D)
	awk -f dv/gate/gate_ivl_model.awk $< > $@ || { rm -f $@; exit 1; }

.PHONY: gate-check-selftest

gate-check-selftest: $(GATE_IVL_RAMS) $(GATE_IVL_CHECKS) $(GATE_SELFTEST)
	iverilog $(GATE_IVL_FLAGS) -DJX_GATE_CHECK_ON=jx_gate_check_selftest_tb.checks_on \
	  -s jx_gate_check_selftest_tb -o $(GATE_BUILD)/selftest.vvp $(GATE_IVL_RAMS) $(GATE_IVL_CHECKS) $(GATE_SELFTEST)
	vvp -n $(GATE_BUILD)/selftest.vvp > $(GATE_BUILD)/selftest.log 2>&1
	@grep -q '^violations done' $(GATE_BUILD)/selftest.log || { echo "FAIL the checker self-test did not finish"; exit 1; }
	@for message in $(GATE_FIRES); do \
	   count=$$(grep -c -F ": $$message" $(GATE_BUILD)/selftest.log); \
	   [ "$$count" -eq 1 ] || { echo "FAIL '$$message' reported $$count times by the checker self-test"; exit 1; }; \
	 done
	@count=$$(grep -c '^ERROR' $(GATE_BUILD)/selftest.log); \
	 [ "$$count" -eq 4 ] || { echo "FAIL $$count reports in the checker self-test, expected 4"; exit 1; }
	@echo "PASS the macro access checkers report each violation of the self-test once"

gate-reset: gate-check-selftest $(GATE_NETLIST) dv/gate/jx_gate_reset_tb.v
	mkdir -p $(GATE_BUILD)
	iverilog $(GATE_IVL_FLAGS) -DJX_GATE_CHECK_ON=jx_gate_reset_tb.checks_on -s jx_gate_reset_tb \
	  -o $(GATE_BUILD)/reset.vvp $(GATE_COMB) $(GATE_SEQ_IVL) $(GATE_IVL_RAMS) $(GATE_IVL_CHECKS) \
	  $(GATE_NETLIST) dv/gate/jx_gate_reset_tb.v
	vvp -n $(GATE_BUILD)/reset.vvp > $(GATE_BUILD)/reset.log 2>&1
	@grep -A1 -m 10 '^ERROR' $(GATE_BUILD)/reset.log; grep -E '^(PASS|FAIL)' $(GATE_BUILD)/reset.log; \
	 grep -q '^PASS' $(GATE_BUILD)/reset.log || exit 1; \
	 fired=$$(grep -c '^ERROR' $(GATE_BUILD)/reset.log); \
	 [ "$$fired" -eq 0 ] || { echo "FAIL $$fired macro access reports in $(GATE_BUILD)/reset.log"; exit 1; }; \
	 echo "PASS no macro access report in $(GATE_BUILD)/reset.log"
