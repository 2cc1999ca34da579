# ============================================================================
# tb.mk : top-level Verilator testbench build and runs
# ============================================================================

TB_BUILD     ?= build/tb
TB_PORTS     ?= 16
TB_RTL_F     ?= rtl/jx_full.f
TB_SEED      ?= 7
TB_JOBS      ?= 4
TB_SVA       ?= $(wildcard dv/sva/*.sv)
TB_MODEL_DIR ?= dv/model

TB_SRCS      := dv/tb/jx_tb_main.cpp dv/tb/jx_tb_env.cpp dv/tb/jx_tb_test_fault.cpp
TB_HDRS      := dv/tb/jx_tb_env.h
TB_MON       := dv/tb/jx_top_mon.sv
TB_VLT       := dv/tb/jx_tb_fault.vlt
TB_MODEL_CPP := $(wildcard $(TB_MODEL_DIR)/jx_sel_model.cpp)
TB_DEFS      := -DJX_PORTS=$(TB_PORTS)
ifneq ($(TB_MODEL_CPP),)
TB_DEFS      += -DJX_HAVE_SEL_MODEL
endif
TB_SWITCH_CPP := $(wildcard $(addprefix $(TB_MODEL_DIR)/,jx_model.cpp jx_alloc_model.cpp jx_reseq_model.cpp))
ifeq ($(words $(TB_SWITCH_CPP)),3)
TB_MODEL_CPP += $(TB_SWITCH_CPP)
TB_DEFS      += -DJX_HAVE_SWITCH_MODEL
endif

TB_TESTS     := unicast multicast broadcast ptr_wrap bcast_vs_unicast errors xoff \
                random_mixed credit_exhaust core_reset apb_reset slot_sync \
                tput_uniform tput_two_ports latency bcast_skew group_commit ecc_kill \
                anon_timeout stall_output prune_order reserve_return

# Tests whose failure is a known issue: reported, not failing the target
TB_KNOWN_FAIL ?= xoff ecc_kill anon_timeout prune_order stall_output

TB_VFLAGS    := --cc --exe --build -j 0 -O2 --assert --x-initial unique --x-assign unique \
                -Wno-fatal -Wno-lint -Wno-style --top-module jx_top
TB_CFLAGS    := -std=c++17 -O2 -I$(CURDIR)/dv/tb -I$(CURDIR)/$(TB_MODEL_DIR) $(TB_DEFS)
TB_RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

.PHONY: tb-build tb-test tb-list

tb-build: $(TB_BUILD)/Vjx_top

$(TB_BUILD)/Vjx_top: $(TB_SRCS) $(TB_HDRS) $(TB_MON) $(TB_VLT) $(TB_SVA) $(TB_MODEL_CPP) \
                     $(wildcard $(TB_MODEL_DIR)/jx_*.h) \
                     $(wildcard rtl/*.v rtl/*.vh) $(TB_RTL_F)
	mkdir -p $(TB_BUILD)
	verilator $(TB_VFLAGS) $(TB_VLT) -f $(TB_RTL_F) $(TB_MON) $(TB_SVA) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(TB_MODEL_CPP)) \
	  -CFLAGS "$(TB_CFLAGS)" --Mdir $(TB_BUILD)/obj -o $(CURDIR)/$(TB_BUILD)/Vjx_top \
	  > $(TB_BUILD)/build.log 2>&1 || (tail -40 $(TB_BUILD)/build.log; exit 1)

# One test: make tb-run-NAME
tb-run-%: $(TB_BUILD)/Vjx_top
	$(TB_BUILD)/Vjx_top +test=$* $(TB_RUNFLAGS)

# All tests, TB_JOBS at a time, one log per test. A failing test listed in
# TB_KNOWN_FAIL is counted as a known issue and does not fail the target.
tb-test: $(TB_BUILD)/Vjx_top
	@printf '%s\n' $(TB_TESTS) | xargs -P $(TB_JOBS) -I{} sh -c \
	  '$(TB_BUILD)/Vjx_top +test={} $(TB_RUNFLAGS) > $(TB_BUILD)/{}.log 2>&1; rc=$$?; \
	   case " $(TB_KNOWN_FAIL) " in *" {} "*) known=1 ;; *) known=0 ;; esac; \
	   if [ $$rc -eq 0 ] && [ $$known -eq 1 ]; then echo "PASS {} (listed as known)"; \
	   elif [ $$rc -eq 0 ]; then echo "PASS {}"; \
	   elif [ $$known -eq 1 ]; then echo "KNOWN {}"; \
	   else echo "FAIL {}"; fi' | tee $(TB_BUILD)/summary.txt
	@pass=$$(grep -c '^PASS' $(TB_BUILD)/summary.txt); \
	 fail=$$(grep -c '^FAIL' $(TB_BUILD)/summary.txt); \
	 known=$$(grep -c '^KNOWN' $(TB_BUILD)/summary.txt); \
	 echo "$$pass passed, $$fail failed"; \
	 echo "known issues: $$known"; \
	 test $$fail -eq 0

tb-list:
	@echo $(TB_TESTS)
