# =============================================================================
# csr.mk : register block and link receiver unit testbenches
# =============================================================================

CSR_DIR    := $(BUILD)/unit/csr
CSR_BUILDS := iq8 cioq8
CSR_SEED   := harbour
CSR_SRCS   := rtl/lps_pkg.sv rtl/lps_sync.sv rtl/lps_csr_core.sv rtl/lps_csr.sv \
              dv/unit/csr/csr_tb.sv
LINK_SRCS  := rtl/lps_pkg.sv rtl/lps_link_rx.sv dv/unit/csr/link_rx_tb.sv

# The C++ is compiled without optimization, because a run takes well under a
# second while an optimized build takes minutes.
CSR_VFLAGS := --binary --assert --timing --timescale 1ps/1ps --no-sched-zero-delay \
              --x-initial unique --x-assign unique -j $(JOBS) -MAKEFLAGS OPT_FAST=-O0 \
              $(VERILATOR_SPLIT)

CSR_ENGINES_iq8   := 1
CSR_ENGINES_cioq8 := 2

.PHONY: test-unit-csr
TEST_TARGETS += test-unit-csr

# -----------------------------------------------------------------------------
# build
# -----------------------------------------------------------------------------

$(CSR_DIR)/%/csr_tb: $(CSR_SRCS) rtl/lps_lint.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) -Mdir $(@D) -o csr_tb --top-module csr_tb \
	  -GENGINES=$(CSR_ENGINES_$*) rtl/lps_lint.vlt $(CSR_SRCS) > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

$(CSR_DIR)/link/link_rx_tb: $(LINK_SRCS) rtl/lps_lint.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) -Mdir $(@D) -o link_rx_tb --top-module link_rx_tb \
	  rtl/lps_lint.vlt $(LINK_SRCS) > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

# -----------------------------------------------------------------------------
# run
# -----------------------------------------------------------------------------

test-unit-csr: $(foreach build,$(CSR_BUILDS),$(CSR_DIR)/$(build)/csr_tb) $(CSR_DIR)/link/link_rx_tb
	$(foreach build,$(CSR_BUILDS),$(CSR_DIR)/$(build)/csr_tb +verilator+rand+reset+2 \
	  +seed=$(CSR_SEED) &&) true
	$(CSR_DIR)/link/link_rx_tb +verilator+rand+reset+2
