# ============================================================================
# cover.mk : merged line, branch and cover point coverage
# ============================================================================
# Include after tb.mk, copy_sel.mk and output.mk, whose sources and flags
# this fragment reuses.

COVER_BUILD  := build/cover
COVER_JOBS   ?= 3
COVER_CC     ?= 3
COVER_PORTS  := 4
COVER_RTL_F  := rtl/jx_reduced.f
COVER_FLAGS  := --coverage-line --coverage-user
COVER_DUMP   := dv/cover/jx_cover_dump.sv
COVER_DPI    := $(CURDIR)/dv/cover/jx_cover_dump.cpp
COVER_CHECK  := dv/cover/jx_cover_check.py
COVER_EXCL   := dv/cover/exclusions.txt
COVER_KNOWN  := dv/cover/known_gaps.txt
COVER_POINTS := dv/sva/jx_cover.sv
COVER_RUN    := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

# The top level is measured on the 4-port build, and the copy selector
# testbench adds its 16-port runs. Every build compiles with COVER_CC jobs.
COVER_TB_VFLAGS  := $(subst -j 0,-j $(COVER_CC),$(TB_VFLAGS))
COVER_TB_CFLAGS  := $(subst -DJX_PORTS=$(TB_PORTS),-DJX_PORTS=$(COVER_PORTS),$(TB_CFLAGS))
COVER_SEL_FLAGS  := $(subst -j 4,-j $(COVER_CC),$(COPY_SEL_VFLAGS))
COVER_OUT_FLAGS  := $(subst -j 4,-j $(COVER_CC),$(filter-out -Mdir $(OUTPUT_BUILD),$(OUTPUT_VFLAGS)))
COVER_EG_FLAGS   := $(subst -j 4,-j $(COVER_CC),$(filter-out -Mdir $(EGRESS_BUILD),$(EGRESS_VFLAGS)))

COVER_TB_BIN  := $(COVER_BUILD)/tb/Vjx_top
COVER_SEL_BIN := $(COVER_BUILD)/copy_sel/np16/Vjx_copy_sel $(COVER_BUILD)/copy_sel/np4/Vjx_copy_sel
COVER_OUT_BIN := $(COVER_BUILD)/output/Vtb_output_top
COVER_EG_BIN  := $(COVER_BUILD)/egress/Vjx_egress

.PHONY: coverage cover-build cover-run cover-report

COVER_MAKE    = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))

coverage:
	@rm -f $(COVER_BUILD)/runs.txt; start=$$(date +%s); \
	 $(COVER_MAKE) -j 2 cover-build && $(COVER_MAKE) cover-run && $(COVER_MAKE) cover-report; \
	 status=$$?; echo "coverage took $$(( $$(date +%s) - start )) s"; exit $$status

cover-build: $(COVER_TB_BIN) $(COVER_SEL_BIN) $(COVER_OUT_BIN) $(COVER_EG_BIN)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
$(COVER_TB_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_MON) $(TB_VLT) $(TB_SVA) $(TB_MODEL_CPP) $(COVER_DUMP) $(COVER_DPI) \
                 $(wildcard $(TB_MODEL_DIR)/jx_*.h) $(wildcard rtl/*.v rtl/*.vh) $(COVER_RTL_F)
	@mkdir -p $(@D)
	verilator $(COVER_TB_VFLAGS) $(COVER_FLAGS) +define+JX_COVER_BIND_TOP $(TB_VLT) -f $(COVER_RTL_F) \
	  $(TB_MON) $(TB_SVA) $(COVER_DUMP) $(addprefix $(CURDIR)/,$(TB_SRCS) $(TB_MODEL_CPP)) $(COVER_DPI) \
	  -CFLAGS "$(COVER_TB_CFLAGS)" --Mdir $(@D)/obj -o $(CURDIR)/$@ > $(@D)/build.log 2>&1 || \
	  (tail -40 $(@D)/build.log; exit 1)

$(COVER_BUILD)/copy_sel/np%/Vjx_copy_sel: $(COPY_SEL_RTL) $(COPY_SEL_TB) $(COPY_SEL_MODEL) $(COVER_POINTS) $(COVER_DUMP) \
                                          $(COVER_DPI)
	@mkdir -p $(@D)
	verilator $(COVER_SEL_FLAGS) $(COVER_FLAGS) +define+JX_COVER_BIND_COPY_SEL \
	  +define+JX_NUM_PORTS=$* -CFLAGS -DJX_NUM_PORTS=$* --Mdir $(@D) -o Vjx_copy_sel \
	  $(COPY_SEL_RTL) $(if $(filter 16,$*),$(COVER_POINTS)) $(COVER_DUMP) $(COPY_SEL_TB) $(COPY_SEL_MODEL) \
	  $(COVER_DPI) > $(@D)/build.log 2>&1 || \
	  (tail -40 $(@D)/build.log; exit 1)

$(COVER_OUT_BIN): $(OUTPUT_RTL) $(OUTPUT_SVA) $(OUTPUT_TB_DIR)/tb_output_top.sv $(OUTPUT_TB_DIR)/tb_output.cpp \
                  $(COVER_POINTS) $(COVER_DUMP) $(COVER_DPI)
	@mkdir -p $(@D)
	verilator $(COVER_OUT_FLAGS) $(COVER_FLAGS) +define+JX_COVER_BIND_OUTPUT \
	  -Mdir $(@D) $(OUTPUT_RTL) $(OUTPUT_SVA) $(OUTPUT_TB_DIR)/tb_output_top.sv $(COVER_POINTS) \
	  $(COVER_DUMP) $(CURDIR)/$(OUTPUT_TB_DIR)/tb_output.cpp $(CURDIR)/dv/model/jx_reseq_model.cpp \
	  $(CURDIR)/dv/model/jx_alloc_model.cpp $(COVER_DPI) > $(@D)/build.log 2>&1 || \
	  (tail -40 $(@D)/build.log; exit 1)

$(COVER_EG_BIN): rtl/jx_sc_grid.v rtl/jx_egress.v dv/sva/jx_egress_sva.sv $(OUTPUT_TB_DIR)/tb_egress.cpp $(COVER_POINTS) $(COVER_DUMP) \
                 $(COVER_DPI)
	@mkdir -p $(@D)
	verilator $(COVER_EG_FLAGS) $(COVER_FLAGS) +define+JX_COVER_BIND_EGRESS \
	  -Mdir $(@D) rtl/jx_sc_grid.v rtl/jx_egress.v dv/sva/jx_egress_sva.sv $(COVER_POINTS) $(COVER_DUMP) \
	  $(CURDIR)/$(OUTPUT_TB_DIR)/tb_egress.cpp $(COVER_DPI) > $(@D)/build.log 2>&1 || \
	  (tail -40 $(@D)/build.log; exit 1)

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
# Every top-level test and unit bench runs COVER_JOBS at a time. The output
# bench runs its directed and random cases without the epoch and stall
# cases, which run for 14 to 24 million cycles. A failing run
# still leaves its data and is listed in the summary. The summary appears only
# when every run has ended, because the mutant run waits for it.
cover-run: cover-build
	@rm -rf $(COVER_BUILD)/data; mkdir -p $(COVER_BUILD)/data $(COVER_BUILD)/logs
	@( for t in $(TB_TESTS); do \
	     echo "top$(COVER_PORTS)_$$t $(COVER_TB_BIN) +test=$$t $(COVER_RUN)"; \
	   done; \
	   for n in 16 4; do \
	     echo "copy_sel_np$$n $(COVER_BUILD)/copy_sel/np$$n/Vjx_copy_sel $(COVER_RUN) +scs=$(COPY_SEL_SCS)"; \
	   done; \
	   echo "output $(COVER_OUT_BIN) $(COVER_RUN) --seed=$(OUTPUT_TB_SEED) --part=main"; \
	   echo "egress $(COVER_EG_BIN) $(COVER_RUN) --seed=$(OUTPUT_TB_SEED)" ) | \
	 xargs -P $(COVER_JOBS) -L 1 sh -c \
	   'name=$$0; JX_COVER_FILE=$(COVER_BUILD)/data/$$name "$$@" > $(COVER_BUILD)/logs/$$name.log 2>&1; \
	    if [ $$? -eq 0 ]; then echo "PASS $$name"; else echo "FAIL $$name"; fi' | \
	 sort | tee $(COVER_BUILD)/runs.tmp
	@mv $(COVER_BUILD)/runs.tmp $(COVER_BUILD)/runs.txt

# ----------------------------------------------------------------------------
# Merge and check
# ----------------------------------------------------------------------------
cover-report:
	verilator_coverage --write $(COVER_BUILD)/merged.dat $(COVER_BUILD)/data/*.dat
	verilator_coverage --annotate $(COVER_BUILD)/annotate $(COVER_BUILD)/merged.dat > /dev/null
	python3 $(COVER_CHECK) --runs $(COVER_BUILD)/data \
	  --exclude $(COVER_EXCL) --known $(COVER_KNOWN) --points $(COVER_POINTS) --results $(COVER_BUILD)/runs.txt \
	  --target 90 | tee $(COVER_BUILD)/report.txt; exit $${PIPESTATUS[0]}
