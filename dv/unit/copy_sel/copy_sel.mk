# ============================================================================
# copy_sel.mk : copy selector unit testbench build and run
# ============================================================================
# Include from the repository root, or run
#   make -f dv/unit/copy_sel/copy_sel.mk copy-sel-check

COPY_SEL_DIR    := dv/unit/copy_sel
COPY_SEL_BUILD  := build/copy_sel
COPY_SEL_RTL    := rtl/jx_sc_grid.v rtl/jx_copy_sel.v rtl/jx_copy_sel_seg.v rtl/jx_copy_sel_tail.v dv/sva/jx_copy_sel_sva.sv
COPY_SEL_MODEL  := $(abspath dv/model/jx_sel_model.cpp)
COPY_SEL_TB     := $(abspath $(COPY_SEL_DIR)/tb_copy_sel.cpp)
COPY_SEL_SEED   ?= 7
COPY_SEL_SCS    ?= 3000
COPY_SEL_VFLAGS := --cc --exe --build -j 4 -O2 --assert --x-initial unique --x-assign unique \
                   -Wno-fatal --public-flat-rw -Irtl --top-module jx_copy_sel \
                   -CFLAGS "-std=c++17 -O2 -I$(abspath dv/model)"

.PHONY: copy-sel-build copy-sel-check

$(COPY_SEL_BUILD)/np%/Vjx_copy_sel: $(COPY_SEL_RTL) $(COPY_SEL_TB) $(COPY_SEL_MODEL)
	@mkdir -p $(COPY_SEL_BUILD)/np$*
	verilator $(COPY_SEL_VFLAGS) +define+JX_NUM_PORTS=$* -CFLAGS -DJX_NUM_PORTS=$* \
	  --Mdir $(COPY_SEL_BUILD)/np$* -o Vjx_copy_sel $(COPY_SEL_RTL) $(COPY_SEL_TB) $(COPY_SEL_MODEL)

copy-sel-build: $(COPY_SEL_BUILD)/np16/Vjx_copy_sel $(COPY_SEL_BUILD)/np4/Vjx_copy_sel

copy-sel-check: copy-sel-build
	@status=0; for n in 16 4; do \
	  $(COPY_SEL_BUILD)/np$$n/Vjx_copy_sel +verilator+rand+reset+2 \
	    +verilator+seed+$(COPY_SEL_SEED) +scs=$(COPY_SEL_SCS) || status=1; \
	done; exit $$status
