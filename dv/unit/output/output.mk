# ============================================================================
# output.mk : resequencer unit testbench build and run
# ============================================================================

OUTPUT_TB_DIR   := dv/unit/output
OUTPUT_SIZES    ?= 16 4
OUTPUT_EPOCH_SIZES ?= 4
OUTPUT_VJOBS    ?= 4
OUTPUT_BUILD    := build/output
OUTPUT_SEED     ?= 7
OUTPUT_TB_SEED  ?= 1
OUTPUT_RTL      := rtl/jx_secded_enc.v rtl/jx_secded_dec.v rtl/jx_word_enc.v rtl/jx_word_dec.v \
                   rtl/jx_sp_ram.v rtl/jx_tp_ram.v rtl/jx_sc_grid.v rtl/jx_output_list.v rtl/jx_output_loss.v rtl/jx_output.v
OUTPUT_SVA      := dv/sva/jx_output_sva.sv dv/sva/jx_output_loss_sva.sv dv/sva/jx_output_list_sva.sv dv/sva/jx_reseq_fair_sva.sv \
                   dv/sva/jx_tp_ram_sva.sv dv/sva/jx_sp_ram_sva.sv
OUTPUT_MODEL    := dv/model/jx_reseq_model.cpp dv/model/jx_reseq_model.h
OUTPUT_VFLAGS   := --cc --exe --build -j $(OUTPUT_VJOBS) -O2 --assert --x-initial unique --x-assign unique \
                   --public-flat-rw -Wno-fatal -Irtl -I$(OUTPUT_TB_DIR) \
                   -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/model" \
                   --top-module tb_output_top
OUTPUT_BINS     := $(foreach n,$(OUTPUT_SIZES),$(OUTPUT_BUILD)/np$(n)/Vtb_output_top)

.PHONY: output-tb output-test output-reseq-test output-epoch-test output-stall-test output-list-test

output-tb: $(OUTPUT_BINS)

output-test: output-reseq-test output-epoch-test output-stall-test output-list-test egress-test

# One build per port count
$(OUTPUT_BUILD)/np%/Vtb_output_top: $(OUTPUT_RTL) $(OUTPUT_SVA) $(OUTPUT_TB_DIR)/tb_output_top.sv \
                                    $(OUTPUT_TB_DIR)/tb_output.cpp $(OUTPUT_MODEL)
	@mkdir -p $(@D)
	verilator $(OUTPUT_VFLAGS) +define+JX_NUM_PORTS=$* -CFLAGS -DJX_NUM_PORTS=$* -Mdir $(@D) \
	    $(OUTPUT_RTL) $(OUTPUT_SVA) $(OUTPUT_TB_DIR)/tb_output_top.sv \
	    $(CURDIR)/$(OUTPUT_TB_DIR)/tb_output.cpp $(CURDIR)/dv/model/jx_reseq_model.cpp \
	    $(CURDIR)/dv/model/jx_alloc_model.cpp

# The directed and random cases, then the epoch case and the stall cases,
# which run on their own. The epoch case writes the class SCs of 15 epoch
# ticks of each class (24 million cycles, about 6 minutes at 4 ports), and
# the stall cases idle for 15.5 epochs of SCs and then write the class SCs of
# two ticks (14 million cycles, about 4.5 minutes). Both run at 4 ports by
# default, because at 16 ports they take about three times as long. The
# epoch logic has no port-count dependence apart from the search width,
# which the main cases cover at both sizes.
output-reseq-test: output-tb
	@status=0; for n in $(OUTPUT_SIZES); do \
	  echo "resequencer unit testbench, $$n ports"; \
	  $(OUTPUT_BUILD)/np$$n/Vtb_output_top +verilator+rand+reset+2 +verilator+seed+$(OUTPUT_SEED) \
	    --seed=$(OUTPUT_TB_SEED) --part=main || status=1; \
	done; exit $$status

output-epoch-test: $(foreach n,$(OUTPUT_EPOCH_SIZES),$(OUTPUT_BUILD)/np$(n)/Vtb_output_top)
	@status=0; for n in $(OUTPUT_EPOCH_SIZES); do \
	  echo "resequencer unit testbench, epoch case, $$n ports"; \
	  $(OUTPUT_BUILD)/np$$n/Vtb_output_top +verilator+rand+reset+2 +verilator+seed+$(OUTPUT_SEED) \
	    --seed=$(OUTPUT_TB_SEED) --part=epoch || status=1; \
	done; exit $$status

output-stall-test: $(foreach n,$(OUTPUT_EPOCH_SIZES),$(OUTPUT_BUILD)/np$(n)/Vtb_output_top)
	@status=0; for n in $(OUTPUT_EPOCH_SIZES); do \
	  echo "resequencer unit testbench, stall and class-tick cases, $$n ports"; \
	  $(OUTPUT_BUILD)/np$$n/Vtb_output_top +verilator+rand+reset+2 +verilator+seed+$(OUTPUT_SEED) \
	    --seed=$(OUTPUT_TB_SEED) --part=stall || status=1; \
	done; exit $$status

# Directed test of the class queues, free list and list ECC
OUTPUT_LIST_BUILD := build/output/list
OUTPUT_LIST_RTL   := rtl/jx_secded_enc.v rtl/jx_secded_dec.v rtl/jx_tp_ram.v rtl/jx_output_list.v
OUTPUT_LIST_SVA   := dv/sva/jx_output_list_sva.sv dv/sva/jx_tp_ram_sva.sv

$(OUTPUT_LIST_BUILD)/Vtb_output_list: $(OUTPUT_LIST_RTL) $(OUTPUT_LIST_SVA) $(OUTPUT_TB_DIR)/tb_output_list.sv
	@mkdir -p $(OUTPUT_LIST_BUILD)
	verilator --binary --timing -j 2 --assert -Wno-fatal -Irtl --top-module tb_output_list \
	    -Mdir $(OUTPUT_LIST_BUILD) $(OUTPUT_LIST_RTL) $(OUTPUT_LIST_SVA) $(OUTPUT_TB_DIR)/tb_output_list.sv

output-list-test: $(OUTPUT_LIST_BUILD)/Vtb_output_list
	$(OUTPUT_LIST_BUILD)/Vtb_output_list

EGRESS_BUILD    := build/output/egress
EGRESS_VFLAGS   := --cc --exe --build -j 4 -O2 --assert --x-initial unique --x-assign unique -Wall -Wno-fatal \
                   -Irtl -CFLAGS "-std=c++17 -O2" --top-module jx_egress -Mdir $(EGRESS_BUILD)

.PHONY: egress-tb egress-test

egress-tb: $(EGRESS_BUILD)/Vjx_egress

$(EGRESS_BUILD)/Vjx_egress: rtl/jx_sc_grid.v rtl/jx_egress.v dv/sva/jx_egress_sva.sv $(OUTPUT_TB_DIR)/tb_egress.cpp
	@mkdir -p $(EGRESS_BUILD)
	verilator $(EGRESS_VFLAGS) rtl/jx_sc_grid.v rtl/jx_egress.v dv/sva/jx_egress_sva.sv \
	    $(CURDIR)/$(OUTPUT_TB_DIR)/tb_egress.cpp

egress-test: egress-tb
	$(EGRESS_BUILD)/Vjx_egress +verilator+rand+reset+2 +verilator+seed+$(OUTPUT_SEED) --seed=$(OUTPUT_TB_SEED)
