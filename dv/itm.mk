# =============================================================================
# itm.mk : ingress traffic manager testbench and cases
# =============================================================================

ITM_DIR         := $(BUILD)/itm_tb
ITM_JOBS        ?= $(JOBS)
ITM_CASES       := $(sort $(wildcard dv/tests/cases/itm_*.case))
ITM_MODEL_SRCS  := $(filter-out %selftest.cpp %_test.cpp %_main.cpp,$(sort $(wildcard dv/itm/model/*.cpp)))
ITM_SRCS        := $(sort $(wildcard dv/itm/tb/*.cpp)) $(ITM_MODEL_SRCS) \
                   $(addprefix dv/tb/,apb_master.cpp case_file.cpp fabric.cpp line_card.cpp link.cpp \
                                      traffic.cpp words.cpp) \
                   dv/model/lps_model.cpp
ITM_HDRS        := $(wildcard dv/itm/tb/*.h dv/itm/model/*.h dv/tb/*.h dv/model/*.h) sw/lps_regs.h
ITM_RUN         := +verilator+rand+reset+2

# builds, longest first: the two shipped ones and the 8-output test builds
ITM_BUILDS              := itm_cioq2 itm_iq itm_cioq8 itm_iq8
ITM_GRANTS_itm_iq8      := 1
ITM_GRANTS_itm_cioq8    := 2
ITM_GRANTS_itm_iq       := 1
ITM_GRANTS_itm_cioq2    := 2
ITM_OUTPUTS_itm_iq8     := 8
ITM_OUTPUTS_itm_cioq8   := 8
ITM_OUTPUTS_itm_iq      := 64
ITM_OUTPUTS_itm_cioq2   := 64

ITM_TEST_TOP      := dv/itm/tb/lps_itm_test_top.sv --top-module lps_itm_test_top
ITM_TEST_FILES    := $(filter-out rtl/lps_itm_iq_top.sv,$(shell cat rtl/lps_itm_iq.f))
ITM_RTL_itm_iq8   := $(ITM_TEST_FILES) $(ITM_TEST_TOP) -GGRANTS=1
ITM_RTL_itm_cioq8 := $(ITM_TEST_FILES) $(ITM_TEST_TOP) -GGRANTS=2
ITM_RTL_itm_iq    := -f rtl/lps_itm_iq.f $(ITM_TEST_TOP) -GGRANTS=1 +define+LPS_ITM_WRAPPER
ITM_RTL_itm_cioq2 := -f rtl/lps_itm_cioq2.f $(ITM_TEST_TOP) -GGRANTS=2 +define+LPS_ITM_WRAPPER

# Without the card reference model the testbench still builds, and every case
# that compares with it fails.
ITM_MODEL_FLAG := $(if $(ITM_MODEL_SRCS),-CFLAGS -DLPS_ITM_MODEL)

ITM_VFLAGS := --cc --exe --build --assert -j $(JOBS) \
              --x-initial unique --x-assign unique --prefix Vtop -o Vtop \
              --output-split-cfuncs 5000 $(VERILATOR_SPLIT) \
              -MAKEFLAGS OPT_FAST=-O1 \
              -CFLAGS "-std=c++17 -Wall -Wextra" \
              -CFLAGS "-I$(abspath dv/itm/tb) -I$(abspath dv/itm/model) -I$(abspath dv/tb)" \
              -CFLAGS "-I$(abspath dv/model) -I$(abspath sw)" $(ITM_MODEL_FLAG)

# cases of one build, named by their build line
itm_cases = $(shell grep -l '^build[[:space:]]\+$(1)\b' $(ITM_CASES) /dev/null)

.PHONY: test-itm-top $(addprefix test-itm-top-,$(ITM_BUILDS))

# -----------------------------------------------------------------------------
# Testbench, one per build
# -----------------------------------------------------------------------------

# The 64-output builds take a lock, so that a parallel make runs only one of
# them at a time.
itm_lock = $(if $(filter 64,$(ITM_OUTPUTS_$(1))),flock $(abspath $(ITM_DIR))/wide.lock)

$(ITM_DIR)/%/Vtop: $(wildcard rtl/*.sv rtl/*.f) dv/itm/tb/lps_itm_test_top.sv $(ITM_SRCS) $(ITM_HDRS)
	mkdir -p $(@D)
	$(call itm_lock,$*) $(VERILATOR) $(ITM_VFLAGS) -Mdir $(@D) \
	  -CFLAGS -DLPS_ITM_GRANTS=$(ITM_GRANTS_$*) -CFLAGS -DLPS_ITM_OUTPUTS=$(ITM_OUTPUTS_$*) \
	  -CFLAGS -DLPS_ENGINES=$(ITM_GRANTS_$*) -CFLAGS -DLPS_PORTS=8 \
	  -CFLAGS -DLPS_ITM_BUILD_NAME=\\\"$*\\\" -CFLAGS -DLPS_BUILD_NAME=\\\"$*\\\" \
	  rtl/lps_lint.vlt $(ITM_RTL_$*) $(abspath $(ITM_SRCS)) > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

# -----------------------------------------------------------------------------
# Cases, run in parallel and reported in order
# -----------------------------------------------------------------------------

# $(1): build
define itm_run
test-itm-top-$(1): $(ITM_DIR)/$(1)/Vtop
	@rm -rf $(ITM_DIR)/log/$(1) && mkdir -p $(ITM_DIR)/log/$(1)
	@printf '%s\n' $$(call itm_cases,$(1)) | grep . | xargs -P $(ITM_JOBS) -I CASE sh -c \
	  'log=$(ITM_DIR)/log/$(1)/$$$$(basename CASE .case); \
	   timeout 1800 $(ITM_DIR)/$(1)/Vtop $(ITM_RUN) +case=CASE > $$$$log.log 2>&1; echo $$$$? > $$$$log.rc'
	@dv/tb/report.sh $(1) $(ITM_DIR)/log/$(1) $$(call itm_cases,$(1))
endef
$(foreach build,$(ITM_BUILDS),$(eval $(call itm_run,$(build))))

# every build that has cases
test-itm-top: $(foreach build,$(ITM_BUILDS),$(if $(call itm_cases,$(build)),test-itm-top-$(build)))

TEST_TARGETS += test-itm-top
