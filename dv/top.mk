# =============================================================================
# top.mk : top-level testbench and cases
# =============================================================================

TOP_DIR    := $(BUILD)/tb
TOP_JOBS   ?= $(JOBS)
TOP_CASES  := $(sort $(wildcard dv/tests/cases/*.case))
TOP_SRCS   := $(sort $(wildcard dv/tb/*.cpp)) \
              $(filter-out %/model_selftest.cpp,$(sort $(wildcard dv/model/*.cpp)))
TOP_HDRS   := $(wildcard dv/tb/*.h dv/model/*.h) sw/lps_regs.h
TOP_RUN    := +verilator+rand+reset+2

# builds, longest first: the two shipped ones and the reduced 8-port test builds
TOP_BUILDS        := cioq2 iq64 cioq8 iq8
TOP_PORTS_iq8     := 8
TOP_PORTS_cioq8   := 8
TOP_PORTS_iq64    := 64
TOP_PORTS_cioq2   := 64
TOP_ENGINES_iq8   := 1
TOP_ENGINES_cioq8 := 2
TOP_ENGINES_iq64  := 1
TOP_ENGINES_cioq2 := 2

TOP_RTL_iq64      := -f rtl/lps_iq64.f --top-module lps_iq64_top
TOP_RTL_cioq2     := -f rtl/lps_cioq2.f --top-module lps_cioq2_top
TOP_TEST_FILES    := $(filter-out rtl/lps_iq64_top.sv,$(shell cat rtl/lps_iq64.f)) dv/tb/lps_test_top.sv
TOP_RTL_iq8       := $(TOP_TEST_FILES) --top-module lps_test_top -GENGINES=1
TOP_RTL_cioq8     := $(TOP_TEST_FILES) --top-module lps_test_top -GENGINES=2

# Long generated functions are split, because GCC otherwise spends most of an
# hour on the largest one. The fast code is compiled at -O1, because a build
# takes far longer than its cases, and -O2 adds about half to the build while
# the cases gain almost nothing.
TOP_VFLAGS := --cc --exe --build --assert -j $(JOBS) \
              --x-initial unique --x-assign unique --prefix Vtop -o Vtop \
              --output-split-cfuncs 5000 $(VERILATOR_SPLIT) \
              -MAKEFLAGS OPT_FAST=-O1 \
              -CFLAGS "-std=c++17 -Wall -Wextra" \
              -CFLAGS "-I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath sw)"

# cases of one build, named by their build line
top_cases = $(shell grep -l '^build[[:space:]]\+$(1)\b' $(TOP_CASES) /dev/null)

.PHONY: test-top $(addprefix test-top-,$(TOP_BUILDS))

# -----------------------------------------------------------------------------
# Testbench, one per build
# -----------------------------------------------------------------------------

# The 64-port builds take a lock, so that a parallel make runs only one of them
# at a time and their memory stays bounded.
top_lock = $(if $(filter 64,$(TOP_PORTS_$(1))),flock $(abspath $(TOP_DIR))/wide.lock)

$(TOP_DIR)/%/Vtop: $(wildcard rtl/*.sv rtl/*.f) dv/tb/lps_test_top.sv $(TOP_SRCS) $(TOP_HDRS)
	mkdir -p $(@D)
	$(call top_lock,$*) $(VERILATOR) $(TOP_VFLAGS) -Mdir $(@D) \
	  -CFLAGS -DLPS_ENGINES=$(TOP_ENGINES_$*) -CFLAGS -DLPS_PORTS=$(TOP_PORTS_$*) \
	  -CFLAGS -DLPS_BUILD_NAME=\\\"$*\\\" \
	  rtl/lps_lint.vlt $(TOP_RTL_$*) $(abspath $(TOP_SRCS)) > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

# When one make runs both, iq64 waits for cioq2 as a prerequisite instead of
# on the lock, so that no job slot is held by a build that cannot start.
ifneq ($(filter test test-top,$(MAKECMDGOALS)),)
$(TOP_DIR)/iq64/Vtop: | $(TOP_DIR)/cioq2/Vtop
endif

# -----------------------------------------------------------------------------
# Cases, run in parallel and reported in order
# -----------------------------------------------------------------------------

# $(1): build
define top_run
test-top-$(1): $(TOP_DIR)/$(1)/Vtop
	@rm -rf $(TOP_DIR)/log/$(1) && mkdir -p $(TOP_DIR)/log/$(1)
	@printf '%s\n' $$(call top_cases,$(1)) | grep . | xargs -P $(TOP_JOBS) -I CASE sh -c \
	  'log=$(TOP_DIR)/log/$(1)/$$$$(basename CASE .case); \
	   timeout 1800 $(TOP_DIR)/$(1)/Vtop $(TOP_RUN) +case=CASE > $$$$log.log 2>&1; echo $$$$? > $$$$log.rc'
	@dv/tb/report.sh $(1) $(TOP_DIR)/log/$(1) $$(call top_cases,$(1))
endef
$(foreach build,$(TOP_BUILDS),$(eval $(call top_run,$(build))))

# every build that has cases
test-top: $(foreach build,$(TOP_BUILDS),$(if $(call top_cases,$(build)),test-top-$(build)))

TEST_TARGETS += test-top
