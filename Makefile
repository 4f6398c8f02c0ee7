# =============================================================================
# Makefile : Lipsia-SCH build, lint, elaboration and tests
# =============================================================================

BUILD    ?= build
BUILDS   := iq64 cioq2
JOBS     ?= $(shell nproc)

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

TEST_TARGETS :=

.PHONY: all lint elab test clean
all: lint elab test

include dv/*.mk

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lps_lint.vlt -f rtl/lps_$*.f --top-module lps_$*_top
	$(SLANG) --quiet -f rtl/lps_$*.f --top lps_$*_top

# -----------------------------------------------------------------------------
# elab
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- lps_$* $(BUILD)/elab

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

test: $(TEST_TARGETS)

clean:
	rm -rf $(BUILD)
