# =============================================================================
# Makefile : Lipsia build, lint, elaboration and tests
# =============================================================================

BUILD    ?= build
BUILDS   := iq64 cioq2 itm_iq itm_cioq2
JOBS     ?= $(shell nproc)

VERILATOR      ?= verilator
SLANG          ?= slang
YOSYS          ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

TEST_TARGETS :=

# -----------------------------------------------------------------------------
# compiler cache
# -----------------------------------------------------------------------------

# The cache is kept in the build folder, so that it works with an empty HOME.
# Paths below the repository are hashed relative to it, so the mutant copies
# under $(BUILD)/mutants hit the objects of the main builds.
ifneq ($(shell command -v ccache),)
export OBJCACHE          := ccache
export CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# Verilator would join its C++ into a few large files. Each file is compiled
# on its own instead, so that a mutant build gets every file that its change
# leaves alone from the cache.
VERILATOR_SPLIT := --output-groups 0

.PHONY: all lint elab test clean
all: lint elab test

include $(wildcard dv/*.mk)
include $(wildcard syn/*.mk)

# The top-level cases start first, because the 64-port builds are the
# longest chain. The mutants run after every other test, so that a failing
# case shows first.
TEST_TARGETS := test-top $(filter-out test-top,$(TEST_TARGETS)) test-mutants

ifneq ($(filter test,$(MAKECMDGOALS)),)
test-mutants: | $(filter-out test-mutants,$(TEST_TARGETS))
endif

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------

RTL_SOURCES  := $(wildcard rtl/*.sv)
FORMAT_FLAGS := --flagfile=rtl/lps_format.flags

.PHONY: lint-format
lint: lint-format $(addprefix lint-,$(BUILDS))

lint-format:
	@test -n "$(RTL_SOURCES)" || { echo "lint-format: no RTL files"; exit 1; }
	@status=0; \
	for file in $(RTL_SOURCES); do \
	  $(VERIBLE_FORMAT) $(FORMAT_FLAGS) --verify $$file || status=1; \
	done; \
	exit $$status

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lps_lint.vlt -f rtl/lps_$*.f --top-module lps_$*_top
	$(SLANG) --quiet -f rtl/lps_$*.f --top lps_$*_top

# -----------------------------------------------------------------------------
# elab
# -----------------------------------------------------------------------------

elab: $(addprefix elab-,$(BUILDS))

SLANG_DRIVE := -Wunassigned-variable -Wundriven-port \
               -Werror=unassigned-variable -Werror=undriven-port

elab-%:
	mkdir -p $(BUILD)/elab
	$(SLANG) --quiet $(SLANG_DRIVE) -f rtl/lps_$*.f --top lps_$*_top
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl -- lps_$* $(BUILD)/elab

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

test: $(TEST_TARGETS)
	@test -n "$(TEST_TARGETS)" || { echo "test: no test targets"; exit 1; }

clean:
	rm -rf $(BUILD)

# -----------------------------------------------------------------------------
# mutants (deliberate test bugs, applied to copies under $(BUILD)/mutants)
# -----------------------------------------------------------------------------

.PHONY: mutants test-mutants
mutants test-mutants:
	python3 dv/mutants/run.py --work $(abspath $(BUILD))/mutants --jobs $(JOBS)

