# =============================================================================
# model.mk : reference model library and self-test
# =============================================================================

MODEL_DIR      := dv/model
MODEL_BUILD    := $(BUILD)/model
MODEL_HDRS     := $(MODEL_DIR)/lps_model.h
MODEL_SRCS     := $(MODEL_DIR)/lps_model.cpp
MODEL_OBJ      := $(MODEL_BUILD)/lps_model.o
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Wpedantic

TEST_TARGETS += test-model

# -----------------------------------------------------------------------------
# build
# -----------------------------------------------------------------------------

$(MODEL_OBJ): $(MODEL_SRCS) $(MODEL_HDRS)
	mkdir -p $(MODEL_BUILD)
	$(CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_BUILD)/model_selftest: $(MODEL_DIR)/model_selftest.cpp $(MODEL_OBJ) $(MODEL_HDRS)
	$(CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_OBJ) -o $@

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

.PHONY: test-model
test-model: $(MODEL_BUILD)/model_selftest
	$<
