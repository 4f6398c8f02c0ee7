# =============================================================================
# voq_image.mk : VOQ image unit testbench
# =============================================================================

VOQ_DIR       := $(BUILD)/unit/voq_image
VOQ_TB_DIR    := dv/unit/voq_image
VOQ_RTL       := $(filter rtl/lps_pkg.sv rtl/lps_slot_timer.sv rtl/lps_ram_% rtl/lps_voq_%,$(shell cat rtl/lps_iq64.f))
VOQ_SRCS      := $(VOQ_RTL) $(VOQ_TB_DIR)/voq_image_tb.sv
VOQ_BUILDS    := iq8 cioq8

# The C++ is compiled without optimization, because the build takes far longer
# than the sequences.
VOQ_VFLAGS    := --binary --assert --timing --timescale 1ps/1ps \
                 --x-initial unique --x-assign unique -j $(JOBS) -MAKEFLAGS OPT_FAST=-O0 \
                 $(VERILATOR_SPLIT)

VOQ_ENGINES_iq8   := 1
VOQ_ENGINES_cioq8 := 2

VOQ_SEQUENCES := snapshot-inflight-heron \
                 zero-rtt-echo-wren \
                 zero-rtt-backlog-kestrel \
                 saturated-snapshot-walrus \
                 snapshot-backlog-otter \
                 ambiguous-run-lynx \
                 full-queue-badger \
                 link-down-busy-falcon \
                 double-arrival-finch \
                 commit-window-marten \
                 reset-read-puffin \
                 random-amber \
                 random-basalt \
                 random-cedar

.PHONY: test-unit-voq-image
TEST_TARGETS += test-unit-voq-image

# -----------------------------------------------------------------------------
# build
# -----------------------------------------------------------------------------

$(VOQ_DIR)/%/voq_image_tb: $(VOQ_SRCS) rtl/lps_lint.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(VOQ_VFLAGS) -Mdir $(@D) -o voq_image_tb --top-module voq_image_tb \
	  -GENGINES=$(VOQ_ENGINES_$*) rtl/lps_lint.vlt $(VOQ_SRCS) > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

# -----------------------------------------------------------------------------
# run
# -----------------------------------------------------------------------------

test-unit-voq-image: $(foreach build,$(VOQ_BUILDS),$(VOQ_DIR)/$(build)/voq_image_tb)
	$(foreach build,$(VOQ_BUILDS),$(VOQ_TB_DIR)/run.sh $(build) $(VOQ_DIR)/$(build)/voq_image_tb \
	  $(VOQ_DIR)/log/$(build) $(VOQ_TB_DIR)/known_failures.txt $(VOQ_SEQUENCES) &&) true
