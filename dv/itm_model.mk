# =============================================================================
# itm_model.mk : ingress card reference model and self-test
# =============================================================================

ITM_REF_DIR      := dv/itm/model
ITM_REF_BUILD    := $(BUILD)/itm_model
ITM_REF_HDRS     := $(ITM_REF_DIR)/itm_model.h dv/model/lps_model.h
ITM_REF_SRCS     := $(ITM_REF_DIR)/itm_model.cpp
ITM_REF_OBJ      := $(ITM_REF_BUILD)/itm_model.o
ITM_REF_SCH_OBJ  := $(BUILD)/model/lps_model.o
ITM_REF_CXXFLAGS := -std=c++17 -O1 -Wall -Wextra -Wpedantic -Idv/model -I$(ITM_REF_DIR)

TEST_TARGETS += test-itm-model

# -----------------------------------------------------------------------------
# build
# -----------------------------------------------------------------------------

# The scheduler model object, built by model.mk, supplies the control word
# CRC and field packing.
$(ITM_REF_OBJ): $(ITM_REF_SRCS) $(ITM_REF_HDRS)
	mkdir -p $(ITM_REF_BUILD)
	$(CXX) $(ITM_REF_CXXFLAGS) -c $< -o $@

$(ITM_REF_BUILD)/model_selftest: $(ITM_REF_DIR)/model_selftest.cpp $(ITM_REF_OBJ) $(ITM_REF_SCH_OBJ) $(ITM_REF_HDRS)
	$(CXX) $(ITM_REF_CXXFLAGS) $< $(ITM_REF_OBJ) $(ITM_REF_SCH_OBJ) -o $@

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

.PHONY: test-itm-model
test-itm-model: $(ITM_REF_BUILD)/model_selftest
	$<
