# =============================================================================
# itm_unit.mk : ITM pack and qm unit testbenches
# =============================================================================

ITM_UNIT_DIR    := $(BUILD)/itm_unit
ITM_UNIT_TB_DIR := dv/itm/unit
ITM_UNIT_LIST   := $(shell cat rtl/lps_itm_iq.f)
ITM_UNIT_COMMON := rtl/lps_pkg.sv rtl/lps_itm_pkg.sv \
                   $(filter-out rtl/lps_pkg.sv rtl/lps_itm_%,$(ITM_UNIT_LIST))

# Verilator is kept to two jobs on the shared machine, and the C++ is
# compiled at -O1 because the builds take longer than the sequences. Lint
# warnings do not stop a build, so that a mutant which only narrows a cast
# still runs, but the elaboration checks of the RTL stay errors.
ITM_UNIT_JOBS   := $(if $(filter 1,$(JOBS)),1,2)
ITM_UNIT_VFLAGS := --cc --exe --build --assert -j $(ITM_UNIT_JOBS) \
                   --x-initial unique --x-assign unique \
                   -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
                   -MAKEFLAGS OPT_FAST=-O1 -CFLAGS "-std=c++17 -O1" \
                   $(VERILATOR_SPLIT)

# -----------------------------------------------------------------------------
# pack
# -----------------------------------------------------------------------------

# Either sequence list can be set in the environment to run a subset.
ITM_PACK_RTL  := $(ITM_UNIT_COMMON) $(filter rtl/lps_itm_pack%,$(ITM_UNIT_LIST))
ITM_PACK_SRCS := $(ITM_PACK_RTL) $(ITM_UNIT_TB_DIR)/pack/pack_dut.sv

ITM_PACK_SEQUENCES ?= random-mixed-amber \
                      one-voq-basalt \
                      start-spacing-cedar \
                      backpressure-dune \
                      held-release-ibis \
                      bucket-starved-kestrel \
                      flush-sweep-heron \
                      held-high-plover \
                      abort-trim-tern \
                      max-length-osprey \
                      sweep-burst-marten \
                      settings-change-lynx \
                      line-rate-stoat \
                      reset-midflight-wren

$(ITM_UNIT_DIR)/pack/pack_tb: $(ITM_PACK_SRCS) $(ITM_UNIT_TB_DIR)/pack/pack_tb.cpp rtl/lps_lint.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(ITM_UNIT_VFLAGS) -Mdir $(@D) -o pack_tb --top-module pack_dut \
	  -GCONFIG='"iq8"' -CFLAGS -DPACK_VOQS=32 \
	  rtl/lps_lint.vlt $(ITM_PACK_SRCS) $(abspath $(ITM_UNIT_TB_DIR)/pack/pack_tb.cpp) \
	  > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

.PHONY: test-itm-unit-pack
test-itm-unit-pack: $(ITM_UNIT_DIR)/pack/pack_tb
	$(ITM_UNIT_TB_DIR)/run.sh pack $< $(ITM_UNIT_DIR)/log/pack \
	  $(ITM_UNIT_TB_DIR)/pack/known_failures.txt $(ITM_PACK_SEQUENCES)

TEST_TARGETS += test-itm-unit-pack

# -----------------------------------------------------------------------------
# qm
# -----------------------------------------------------------------------------

ITM_QM_RTL  := $(ITM_UNIT_COMMON) $(filter rtl/lps_itm_qm%,$(ITM_UNIT_LIST))
ITM_QM_SRCS := $(ITM_QM_RTL) $(ITM_UNIT_TB_DIR)/qm/qm_dut.sv

ITM_QM_SEQUENCES ?= build-sizes-amber \
                    random-traffic-basalt \
                    admission-pressure-cedar \
                    page-churn-dune \
                    record-full-ibis \
                    fetch-follow-kestrel \
                    wdesc-backpressure-heron \
                    alpha-sweep-plover \
                    admission-burst-tern \
                    tail-pages-falcon \
                    reset-midflight-wren

# The qm bench runs in both 8-output configurations, because ITM-CIOQ2
# releases two cells in one cycle.
ITM_QM_BUILDS        := iq8 cioq8
ITM_QM_GRANTS_iq8    := 1
ITM_QM_GRANTS_cioq8  := 2

$(ITM_UNIT_DIR)/qm/%/qm_tb: $(ITM_QM_SRCS) $(ITM_UNIT_TB_DIR)/qm/qm_tb.cpp rtl/lps_lint.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(ITM_UNIT_VFLAGS) -Mdir $(@D) -o qm_tb --top-module qm_dut \
	  -GCONFIG='"$*"' -CFLAGS -DQM_VOQS=32 -CFLAGS -DQM_PAGES=64 -CFLAGS -DQM_RECORDS=32 \
	  -CFLAGS -DQM_GRANTS=$(ITM_QM_GRANTS_$*) \
	  rtl/lps_lint.vlt $(ITM_QM_SRCS) $(abspath $(ITM_UNIT_TB_DIR)/qm/qm_tb.cpp) \
	  > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

.PHONY: test-itm-unit-qm
test-itm-unit-qm: $(foreach build,$(ITM_QM_BUILDS),$(ITM_UNIT_DIR)/qm/$(build)/qm_tb)
	$(foreach build,$(ITM_QM_BUILDS),$(ITM_UNIT_TB_DIR)/run.sh qm $(ITM_UNIT_DIR)/qm/$(build)/qm_tb \
	  $(ITM_UNIT_DIR)/log/qm/$(build) $(ITM_UNIT_TB_DIR)/qm/known_failures.txt $(ITM_QM_SEQUENCES) &&) true

TEST_TARGETS += test-itm-unit-qm

# -----------------------------------------------------------------------------
# mutant targets
# -----------------------------------------------------------------------------

# dv/mutants/run.py runs a row as a make target when its test starts with
# test-unit-, so the mutant rows name these.
.PHONY: test-unit-itm-pack test-unit-itm-qm
test-unit-itm-pack: test-itm-unit-pack
test-unit-itm-qm: test-itm-unit-qm
