# ============================================================================
# tb.mk : top-level Verilator testbench builds and runs
# ============================================================================

# Sizes
# Each size builds into build/tb<size>. A size is a port count, or 4e, the
# 4-port build with epochs of 2^8 class SCs. TB_PORTS and TB_BUILD pick the
# size of tb-build and tb-run-NAME, and tb-test runs every size of TB_SIZES.
# TB_TESTS runs at the sizes of TB_SUITE_SIZES, and the short-epoch build
# runs only its own list.
TB_SIZES     ?= 16 4 4e
TB_SUITE_SIZES := $(filter-out %e,$(TB_SIZES))
TB_PORTS     ?= 16
TB_ROOT      := build/tb
TB_BUILD     ?= $(TB_ROOT)$(TB_PORTS)
TB_RTL_F_16  ?= rtl/jx_full.f
TB_RTL_F_4   ?= rtl/jx_reduced.f
TB_RTL_F_4e  ?= rtl/jx_reduced.f
TB_RTL_F     ?= $(TB_RTL_F_$(TB_PORTS))
TB_VDEFS_4e  := +define+JX_EPOCH_W=8
TB_CDEFS_4e  := -DJX_EPOCH_W=8
TB_SEED      ?= 7
TB_JOBS      ?= 4
TB_VJOBS     ?= 3
TB_SVA       ?= $(wildcard dv/sva/*.sv)
TB_MODEL_DIR ?= dv/model

TB_SRCS      := dv/tb/jx_tb_main.cpp dv/tb/jx_tb_env.cpp dv/tb/jx_tb_test_fault.cpp
TB_SRCS      += dv/tb/jx_tb_test_release.cpp dv/tb/jx_tb_test_lists.cpp
TB_SRCS      += dv/tb/jx_tb_backdoor.cpp dv/tb/jx_tb_test_words.cpp
TB_SRCS      += dv/tb/jx_tb_test_apb.cpp
TB_SRCS      += dv/tb/jx_tb_test_ring.cpp
TB_SRCS      += dv/tb/jx_tb_test_ecc.cpp
TB_SRCS      += dv/tb/jx_tb_test_stress.cpp
TB_SRCS      += dv/tb/jx_tb_test_sync.cpp
TB_SRCS      += dv/tb/jx_tb_test_swap.cpp
TB_SRCS      += dv/tb/jx_tb_test_rate.cpp
TB_SRCS      += dv/tb/jx_tb_test_regs.cpp
TB_SRCS      += dv/tb/jx_tb_age.cpp dv/tb/jx_tb_test_age.cpp
TB_SRCS      += dv/tb/jx_tb_reserve.cpp
TB_SRCS      += dv/tb/jx_tb_test_limits.cpp
TB_SRCS      += dv/tb/jx_tb_test_cross.cpp
TB_SRCS      += dv/tb/jx_tb_test_stall.cpp
TB_SRCS      += dv/tb/jx_tb_test_starve.cpp
TB_SRCS      += dv/tb/jx_tb_test_held.cpp
TB_SRCS      += dv/tb/jx_tb_test_aged.cpp
TB_HDRS      := dv/tb/jx_tb_env.h dv/tb/jx_tb_backdoor.h dv/tb/jx_tb_regs.h dv/tb/jx_tb_age.h dv/tb/jx_tb_loss.h \
                dv/tb/jx_tb_steer.h
TB_MON       := dv/tb/jx_top_mon.sv
TB_VLT       := dv/tb/jx_tb_backdoor.vlt
# Both models are always linked. Every source is a prerequisite of the
# build, so a missing one stops it instead of leaving a check out.
TB_MODEL_CPP := $(addprefix $(TB_MODEL_DIR)/,jx_sel_model.cpp jx_model.cpp jx_alloc_model.cpp jx_reseq_model.cpp)
TB_MODEL_HDRS := $(addprefix $(TB_MODEL_DIR)/,jx_sel_model.h jx_model.h jx_alloc_model.h jx_reseq_model.h)
TB_MODEL_DEFS := -DJX_HAVE_SEL_MODEL -DJX_HAVE_SWITCH_MODEL
TB_DEFS      := -DJX_PORTS=$(TB_PORTS) $(TB_MODEL_DEFS)

TB_TESTS     := unicast multicast broadcast ptr_wrap bcast_vs_unicast errors xoff \
                random_mixed credit_exhaust core_reset apb_reset slot_sync \
                tput_uniform tput_two_ports latency bcast_skew group_commit ecc_kill \
                anon_timeout stall_output prune_order reserve_return bcast_stall bcast_stall_seed127 bcast_stall_pinned desc_reserve \
                ecc_log mid_buf_full mid_buf_top commit_lookups group_ecc sync_lock sync_lock_queued
TB_TESTS     += multi_stall irq_pin reset_ports low_share ecc_arrays ib_desc_loss ib_desc_fatal link_fatal
TB_TESTS     += inject_refused ob_link_ecc ob_free_ecc ib_free_fatal mb_free_fatal
TB_TESTS     += word_ecc_single word_ecc_double
TB_TESTS     += core_reset_response group_ecc_rate ib_ring_laps
TB_TESTS     += ecc_copy_corr ecc_same_cycle
TB_TESTS     += stress_backpressure
TB_TESTS     += sync_pin_delay sync_lock_first sync_reset_high core_reset_hold
TB_TESTS     += group_swap
TB_TESTS     += line_rate no_slot
TB_TESTS     += reg_map class_map class_limit w1c_event ecc_sources sync_pending
TB_TESTS     += age_starve
TB_TESTS     += anon_trickle loss_bound
TB_TESTS     += slot_reuse limit_lower
TB_TESTS     += anon_cross anon_cross_trickle anon_stalled_head

# Tests of one size only, run ahead of the rest. stall_two_lossy simulates
# 12 million cycles, about 20 minutes at 4 ports and about 3 hours at 16, and
# the coverage runs leave it out. stall_two_lossy_trickle is as long and is run
# only by name (make tb-run-stall_two_lossy_trickle TB_PORTS=4), to keep make
# test within its time. reserve_starve steers copies into the middle buffers
# of the 4-port build, where the slot turn-around matches the diagonal cycle.
TB_TESTS_4   := stall_two_lossy reserve_starve
TB_BY_NAME   := stall_two_lossy_trickle
TB_TESTS_16  :=
TB_TESTS_4e  := held_two_lossy hold_two_lossy aged_low
TB_SIZE_RUNS := $(foreach s,$(TB_SIZES),$(addprefix $(s):,$(TB_TESTS_$(s))))

# Longest runs first, so that the parallel runs end together
TB_LONG      := tput_uniform tput_two_ports stall_output random_mixed

# Tests whose failure is a known issue, per size: reported, not failing the target
TB_KNOWN_FAIL_16 ?=
TB_KNOWN_FAIL_4  ?=
TB_KNOWN_FAIL_4e ?=
TB_KNOWN_FAIL    ?= $(TB_KNOWN_FAIL_$(TB_PORTS))

# Large generated functions are split, because gcc spends most of the build on
# a few functions of tens of thousands of lines.
TB_VFLAGS    := --cc --exe --build -j $(TB_VJOBS) --output-split-cfuncs 3000 -O2 --assert \
                --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style --top-module jx_top
TB_CFLAGS_BASE := -std=c++17 -O2 -I$(CURDIR)/dv/tb -I$(CURDIR)/$(TB_MODEL_DIR)
TB_CFLAGS    := $(TB_CFLAGS_BASE) $(TB_DEFS)
TB_RUNFLAGS  := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

.PHONY: tb-build tb-build-all tb-test tb-list

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
tb-build: $(TB_BUILD)/Vjx_top

tb-build-all: $(foreach s,$(TB_SIZES),$(TB_ROOT)$(s)/Vjx_top)

# The stem of the build folder is the size, whose number is the port count
$(TB_ROOT)%/Vjx_top: $(TB_SRCS) $(TB_HDRS) $(TB_MON) $(TB_VLT) $(TB_SVA) $(TB_MODEL_CPP) $(TB_MODEL_HDRS) \
                     $(wildcard rtl/*.v rtl/*.vh) $(TB_RTL_F_16) $(TB_RTL_F_4)
	@test -n "$(TB_RTL_F_$*)" || { echo "no file list for size $* (TB_RTL_F_$*)"; exit 1; }
	mkdir -p $(@D)
	verilator $(TB_VFLAGS) $(TB_VDEFS_$*) $(TB_VLT) -f $(TB_RTL_F_$*) $(TB_MON) $(TB_SVA) \
	  $(addprefix $(CURDIR)/,$(TB_SRCS) $(TB_MODEL_CPP)) \
	  -CFLAGS "$(TB_CFLAGS_BASE) -DJX_PORTS=$(patsubst %e,%,$*) $(TB_CDEFS_$*) $(TB_MODEL_DEFS)" \
	  --Mdir $(@D)/obj -o $(CURDIR)/$@ \
	  > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# One test at one size: make [TB_PORTS=4] tb-run-NAME
tb-run-%: $(TB_BUILD)/Vjx_top
	$(TB_BUILD)/Vjx_top +test=$* $(TB_RUNFLAGS)

# All tests at all sizes, TB_JOBS at a time, one log per test in the build
# folder of its size. A failing test listed in the known-fail list of its size
# is counted as a known issue and does not fail the target.
TB_ORDER := $(TB_LONG) $(filter-out $(TB_LONG),$(TB_TESTS))

tb-test: $(foreach s,$(TB_SIZES),$(TB_ROOT)$(s)/Vjx_top)
	@$(foreach s,$(TB_SIZES),rm -f $(TB_ROOT)$(s)/summary.txt; echo " $(TB_KNOWN_FAIL_$(s)) " > $(TB_ROOT)$(s)/known.txt;)
	@start=$$(date +%s); \
	 { for r in $(TB_SIZE_RUNS); do echo "$${r%%:*} $${r#*:}"; done; \
	   for t in $(TB_ORDER); do for s in $(TB_SUITE_SIZES); do echo "$$s $$t"; done; done; } | \
	 xargs -P $(TB_JOBS) -L 1 sh -c \
	  'dir=$(TB_ROOT)$$0; begin=$$(date +%s); \
	   $$dir/Vjx_top +test=$$1 $(TB_RUNFLAGS) > $$dir/$$1.log 2>&1; rc=$$?; \
	   took=$$(( $$(date +%s) - begin )); \
	   known=$$(cat $$dir/known.txt); \
	   case " $$known " in *" $$1 "*) listed=1 ;; *) listed=0 ;; esac; \
	   if [ $$rc -eq 0 ] && [ $$listed -eq 1 ]; then word="PASS"; note=" (listed as known)"; \
	   elif [ $$rc -eq 0 ]; then word="PASS"; note=""; \
	   elif [ $$listed -eq 1 ]; then word="KNOWN"; note=""; \
	   else word="FAIL"; note=""; fi; \
	   line="$$word $$1 ($$0 ports, $$took s)$$note"; \
	   echo "$$line" >> $$dir/summary.txt; echo "$$line"'; \
	 status=0; \
	 for s in $(TB_SIZES); do \
	   f=$(TB_ROOT)$$s/summary.txt; \
	   pass=$$(grep -c '^PASS' $$f); fail=$$(grep -c '^FAIL' $$f); known=$$(grep -c '^KNOWN' $$f); \
	   ran=$$(( pass + fail + known )); \
	   case " $(TB_SUITE_SIZES) " in *" $$s "*) expected=$(words $(TB_TESTS)) ;; *) expected=0 ;; esac; \
	   for r in $(TB_SIZE_RUNS); do [ "$${r%%:*}" = "$$s" ] && expected=$$(( expected + 1 )); done; \
	   secs=$$(sed -n 's/.* ports, \([0-9]*\) s).*/\1/p' $$f | awk '{ t += $$1 } END { print t + 0 }'); \
	   echo "$$s ports: $$pass passed, $$fail failed, known issues: $$known, run time $$secs s"; \
	   if [ $$fail -ne 0 ] || [ $$ran -ne $$expected ]; then status=1; fi; \
	 done; \
	 echo "top-level tests took $$(( $$(date +%s) - start )) s"; \
	 exit $$status

tb-list:
	@echo $(TB_TESTS)
	@$(foreach s,$(TB_SIZES),$(if $(TB_TESTS_$(s)),echo "$(s) ports only: $(TB_TESTS_$(s))";))
	@echo "by name only: $(TB_BY_NAME)"
