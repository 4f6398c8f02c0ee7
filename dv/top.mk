# =============================================================================
# top.mk : top-level testbench and cases
# =============================================================================

TOP_DIR    := $(BUILD)/tb
TOP_JOBS   ?= $(JOBS)
TOP_CASES  := $(sort $(wildcard dv/tests/cases/*.case))
TOP_SRCS   := $(sort $(wildcard dv/tb/*.cpp)) \
              $(filter-out %/model_selftest.cpp,$(sort $(wildcard dv/model/*.cpp)))
TOP_HDRS   := $(wildcard dv/tb/*.h dv/model/*.h) sw/lps_regs.h

TOP_ENGINES_iq64  := 1
TOP_ENGINES_cioq2 := 2

# Long generated functions are split, because GCC at -O2 otherwise spends most
# of an hour on the largest one.
TOP_VFLAGS := --cc --exe --build --assert -j $(JOBS) \
              --x-initial unique --x-assign unique --prefix Vtop -o Vtop \
              --output-split-cfuncs 5000 \
              -MAKEFLAGS OPT_FAST=-O2 \
              -CFLAGS "-std=c++17 -Wall -Wextra" \
              -CFLAGS "-I$(abspath dv/tb) -I$(abspath dv/model) -I$(abspath sw)"

TOP_RUN    := +verilator+rand+reset+2

.PHONY: test-top

# -----------------------------------------------------------------------------
# Harness, one per build
# -----------------------------------------------------------------------------

$(TOP_DIR)/%/Vtop: rtl/lps_%.f $(wildcard rtl/*.sv) $(TOP_SRCS) $(TOP_HDRS)
	mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) -CFLAGS -DLPS_ENGINES=$(TOP_ENGINES_$*) -Mdir $(@D) \
	  rtl/lps_lint.vlt -f rtl/lps_$*.f --top-module lps_$*_top $(abspath $(TOP_SRCS))

# -----------------------------------------------------------------------------
# Cases, run in parallel and reported in order
# -----------------------------------------------------------------------------

test-top: $(TOP_DIR)/iq64/Vtop
	@rm -rf $(TOP_DIR)/log && mkdir -p $(TOP_DIR)/log
	@printf '%s\n' $(TOP_CASES) | xargs -P $(TOP_JOBS) -I CASE sh -c \
	  'log=$(TOP_DIR)/log/$$(basename CASE .case); \
	   timeout 900 $(TOP_DIR)/iq64/Vtop $(TOP_RUN) +case=CASE > $$log.log 2>&1; echo $$? > $$log.rc'
	@pass=0; fail=0; \
	for case in $(TOP_CASES); do \
	  name=$$(basename $$case .case); cat $(TOP_DIR)/log/$$name.log; \
	  if [ "$$(cat $(TOP_DIR)/log/$$name.rc)" = 0 ]; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); grep -q "^$$name: FAIL" $(TOP_DIR)/log/$$name.log || \
	    echo "$$name: FAIL (exit $$(cat $(TOP_DIR)/log/$$name.rc))"; fi; \
	done; \
	echo "top: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

TEST_TARGETS += test-top
