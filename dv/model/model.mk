# ============================================================================
# model.mk : reference model library and self-tests
# ============================================================================

MODEL_DIR      := dv/model
MODEL_BUILD    := build/model
MODEL_CXX      ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -g -Wall -Wextra -Werror -I$(MODEL_DIR)

MODEL_SRCS     := $(MODEL_DIR)/jx_sel_model.cpp \
                  $(MODEL_DIR)/jx_alloc_model.cpp \
                  $(MODEL_DIR)/jx_reseq_model.cpp \
                  $(MODEL_DIR)/jx_model.cpp
MODEL_OBJS     := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_LIB      := $(MODEL_BUILD)/libjx_model.a
MODEL_TESTS    := test_worked_example \
                  test_sel_model \
                  test_reseq_model \
                  test_model \
                  test_regs
MODEL_BINS     := $(addprefix $(MODEL_BUILD)/,$(MODEL_TESTS))

.PHONY: model-lib model-tests model-check

model-lib: $(MODEL_LIB)

model-tests: $(MODEL_BINS)

model-check: $(MODEL_BINS)
	@status=0; for t in $(MODEL_BINS); do echo "$$t"; $$t || status=1; done; exit $$status

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/test_%: $(MODEL_DIR)/test_%.cpp $(MODEL_LIB) $(wildcard $(MODEL_DIR)/*.h)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $< $(MODEL_LIB) -o $@

# The register test also compiles the software header and the testbench map
$(MODEL_BUILD)/test_regs: sw/jx_regs.h dv/tb/jx_tb_regs.h
