# =============================================================================
# match.mk : matching engine unit testbench
# =============================================================================

MATCH_DIR    := $(BUILD)/unit/match
MATCH_TB_DIR := dv/unit/match
MATCH_RTL    := rtl/lps_pkg.sv rtl/lps_rr_arb.sv rtl/lps_match.sv
MATCH_SRCS   := $(MATCH_RTL) $(MATCH_TB_DIR)/match_dut.sv

# The C++ is compiled at -O1, because the builds take longer than the sequences.
MATCH_VFLAGS := --cc --exe --build --assert -j $(JOBS) \
                --x-initial unique --x-assign unique --top-module match_dut \
                -MAKEFLAGS OPT_FAST=-O1 -CFLAGS "-std=c++17 -O1 -Wall -Wextra"

# builds: configuration, engine and whether credits are validated
MATCH_BUILDS         := iq8 cioq8_a cioq8_b iq64
MATCH_CONFIG_iq8     := iq8
MATCH_CONFIG_cioq8_a := cioq8
MATCH_CONFIG_cioq8_b := cioq8
MATCH_CONFIG_iq64    := iq64
MATCH_ENGINE_iq8     := 0
MATCH_ENGINE_cioq8_a := 0
MATCH_ENGINE_cioq8_b := 1
MATCH_ENGINE_iq64    := 0
MATCH_PORTS_iq8      := 8
MATCH_PORTS_cioq8_a  := 8
MATCH_PORTS_cioq8_b  := 8
MATCH_PORTS_iq64     := 64
MATCH_CREDITS_iq8    := 0
MATCH_CREDITS_cioq8_a := 1
MATCH_CREDITS_cioq8_b := 1
MATCH_CREDITS_iq64   := 0

MATCH_SEQUENCES := random-sparse-amber \
                   random-dense-basalt \
                   random-weighted-cedar \
                   random-class0-dune \
                   validation-drop-ibis \
                   reset-midflight-wren \
                   frozen-pointer-kestrel \
                   late-accept-plover \
                   dropped-first-tern \
                   diagonal-osprey \
                   random-mixed-garnet

# the slot wrap takes 66,000 matchings, too long at 64 ports
MATCH_SEQUENCES_iq8     := $(MATCH_SEQUENCES) slot-wrap-heron
MATCH_SEQUENCES_cioq8_a := $(MATCH_SEQUENCES) slot-wrap-heron
MATCH_SEQUENCES_cioq8_b := $(MATCH_SEQUENCES) slot-wrap-heron
MATCH_SEQUENCES_iq64    := $(MATCH_SEQUENCES)

.PHONY: test-unit-match
TEST_TARGETS += test-unit-match

# -----------------------------------------------------------------------------
# build
# -----------------------------------------------------------------------------

$(MATCH_DIR)/%/match_tb: $(MATCH_SRCS) $(MATCH_TB_DIR)/match_tb.cpp rtl/lps_lint.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(MATCH_VFLAGS) -Mdir $(@D) -o match_tb \
	  -GCONFIG='"$(MATCH_CONFIG_$*)"' -GENGINE=$(MATCH_ENGINE_$*) \
	  -CFLAGS "-DMATCH_PORTS=$(MATCH_PORTS_$*) -DMATCH_ENGINE=$(MATCH_ENGINE_$*)" \
	  -CFLAGS -DMATCH_CREDITS=$(MATCH_CREDITS_$*) \
	  rtl/lps_lint.vlt $(MATCH_SRCS) $(abspath $(MATCH_TB_DIR)/match_tb.cpp) > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

# -----------------------------------------------------------------------------
# run
# -----------------------------------------------------------------------------

test-unit-match: $(foreach build,$(MATCH_BUILDS),$(MATCH_DIR)/$(build)/match_tb)
	$(foreach build,$(MATCH_BUILDS),$(MATCH_TB_DIR)/run.sh $(build) $(MATCH_DIR)/$(build)/match_tb \
	  $(MATCH_DIR)/log/$(build) $(MATCH_TB_DIR)/known_failures.txt $(MATCH_SEQUENCES_$(build)) &&) true
