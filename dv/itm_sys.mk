# =============================================================================
# itm_sys.mk : scheduler and ITM line cards in one fabric
# =============================================================================

SYS_DIR   := $(BUILD)/itm_sys
SYS_JOBS  ?= $(JOBS)
SYS_CASES := $(sort $(wildcard dv/tests/cases/sys_*.case))
SYS_SRCS  := $(sort $(wildcard dv/itm/sys/*.cpp)) \
             $(addprefix dv/itm/tb/,axi_dram.cpp bench_report.cpp case_line.cpp cell_check.cpp itm_case.cpp \
                                    packet_source.cpp) \
             $(addprefix dv/tb/,apb_master.cpp case_file.cpp fabric.cpp link.cpp words.cpp) \
             dv/model/lps_model.cpp
SYS_HDRS  := $(wildcard dv/itm/sys/*.h dv/itm/tb/*.h dv/tb/*.h dv/model/*.h) sw/lps_regs.h
SYS_RUN   := +verilator+rand+reset+2

# builds, longest first, and the make target of each
SYS_BUILDS            := sys_cioq8 sys_iq8
SYS_ENGINES_sys_iq8   := 1
SYS_ENGINES_sys_cioq8 := 2
SYS_TARGET_sys_iq8    := iq8
SYS_TARGET_sys_cioq8  := cioq8

# The 8-port scheduler test build and the 8-output card, each file once
SYS_SCHEDULER_FILES := $(filter-out rtl/lps_iq64_top.sv,$(shell cat rtl/lps_iq64.f)) dv/tb/lps_test_top.sv
SYS_CARD_FILES      := $(filter-out rtl/lps_itm_iq_top.sv $(SYS_SCHEDULER_FILES),$(shell cat rtl/lps_itm_iq.f)) \
                       dv/itm/tb/lps_itm_test_top.sv
SYS_RTL             := $(SYS_SCHEDULER_FILES) $(SYS_CARD_FILES) dv/itm/sys/lps_sys_top.sv \
                       --top-module lps_sys_top

SYS_VFLAGS := --cc --exe --build --assert -j $(JOBS) \
              --x-initial unique --x-assign unique --prefix Vtop -o Vtop \
              --output-split-cfuncs 5000 $(VERILATOR_SPLIT) \
              -MAKEFLAGS OPT_FAST=-O1 \
              -CFLAGS "-std=c++17 -Wall -Wextra" \
              -CFLAGS "-I$(abspath dv/itm/sys) -I$(abspath dv/itm/tb) -I$(abspath dv/tb)" \
              -CFLAGS "-I$(abspath dv/model) -I$(abspath sw)"

# cases of one build, named by their build line
sys_cases = $(shell grep -l '^build[[:space:]]\+$(1)\b' $(SYS_CASES) /dev/null)

.PHONY: test-itm-sys $(foreach build,$(SYS_BUILDS),test-itm-sys-$(SYS_TARGET_$(build)))

# -----------------------------------------------------------------------------
# Testbench, one per build
# -----------------------------------------------------------------------------

$(SYS_DIR)/%/Vtop: $(wildcard rtl/*.sv rtl/*.f) dv/tb/lps_test_top.sv dv/itm/tb/lps_itm_test_top.sv \
                   dv/itm/sys/lps_sys_top.sv $(SYS_SRCS) $(SYS_HDRS)
	mkdir -p $(@D)
	$(VERILATOR) $(SYS_VFLAGS) -Mdir $(@D) -GENGINES=$(SYS_ENGINES_$*) \
	  -CFLAGS -DLPS_ENGINES=$(SYS_ENGINES_$*) -CFLAGS -DLPS_PORTS=8 \
	  -CFLAGS -DLPS_ITM_GRANTS=$(SYS_ENGINES_$*) -CFLAGS -DLPS_ITM_OUTPUTS=8 \
	  -CFLAGS -DLPS_SYS_BUILD_NAME=\\\"$*\\\" -CFLAGS -DLPS_BUILD_NAME=\\\"$*\\\" \
	  rtl/lps_lint.vlt $(SYS_RTL) $(abspath $(SYS_SRCS)) > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

# -----------------------------------------------------------------------------
# Cases, run in parallel and reported in order
# -----------------------------------------------------------------------------

# $(1): build
define sys_run
test-itm-sys-$(SYS_TARGET_$(1)): $(SYS_DIR)/$(1)/Vtop
	@rm -rf $(SYS_DIR)/log/$(1) && mkdir -p $(SYS_DIR)/log/$(1)
	@printf '%s\n' $$(call sys_cases,$(1)) | grep . | xargs -P $(SYS_JOBS) -I CASE sh -c \
	  'log=$(SYS_DIR)/log/$(1)/$$$$(basename CASE .case); \
	   timeout 1800 $(SYS_DIR)/$(1)/Vtop $(SYS_RUN) +case=CASE > $$$$log.log 2>&1; echo $$$$? > $$$$log.rc'
	@dv/tb/report.sh $(1) $(SYS_DIR)/log/$(1) $$(call sys_cases,$(1))
endef
$(foreach build,$(SYS_BUILDS),$(eval $(call sys_run,$(build))))

test-itm-sys: $(foreach build,$(SYS_BUILDS),test-itm-sys-$(SYS_TARGET_$(build)))

TEST_TARGETS += test-itm-sys
