# =============================================================================
# coverage.mk : line, branch and cover-point coverage
# =============================================================================

COV_DIR      := $(BUILD)/coverage
COV_DATA     := $(COV_DIR)/data
COV_SRC_DIR  := dv/coverage
COV_BUILDS   := iq8 cioq8
COV_JOBS     ?= $(JOBS)
COV_TARGET   := 90
COV_FLAGS    := --coverage-line --coverage-user -fno-split
COV_APB_SV   := $(COV_SRC_DIR)/lps_cover_apb.sv
COV_SV       := $(COV_SRC_DIR)/lps_cover.sv $(COV_APB_SV)
COV_CPP      := $(COV_SRC_DIR)/cover_write.cpp
COV_REPORT   := $(COV_SRC_DIR)/report.py
COV_EXCLUDE  := $(COV_SRC_DIR)/exclusions.tsv
COV_RTL      := $(wildcard rtl/*.sv rtl/*.f rtl/*.vlt)
COV_DEPS     := $(COV_RTL) $(wildcard dv/tb/* dv/model/*) $(COV_SV) $(COV_CPP)
COV_RUN      := +verilator+rand+reset+2
VERILATOR_COVERAGE ?= verilator_coverage

# Block splitting is turned off (-fno-split), because Verilator otherwise
# moves the line count of a combinational block into a constant part that is
# run once at time zero, so that the block never counts after reset.

# This file is read before top.mk and the unit fragments, so their sources,
# flags and case lists are named only inside recipes.

.PHONY: coverage coverage-unit $(addprefix coverage-top-,$(COV_BUILDS))

# -----------------------------------------------------------------------------
# Top-level testbenches
# -----------------------------------------------------------------------------

$(COV_DIR)/%/Vtop: $(COV_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(COV_FLAGS) -Mdir $(@D) \
	  -CFLAGS -DLPS_ENGINES=$(TOP_ENGINES_$*) -CFLAGS -DLPS_PORTS=$(TOP_PORTS_$*) \
	  -CFLAGS -DLPS_BUILD_NAME=\\\"$*\\\" \
	  rtl/lps_lint.vlt $(TOP_RTL_$*) $(COV_SV) $(abspath $(TOP_SRCS) $(COV_CPP)) \
	  > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

# Every case runs, failing ones included, because the figure counts what was
# exercised. A case that leaves no data file fails the report.
# $(1): build, $(2): function that lists its cases
define cov_run
coverage-top-$(1): $(COV_DIR)/$(1)/Vtop
	@rm -rf $(COV_DATA)/$(1) && mkdir -p $(COV_DATA)/$(1)
	@printf '%s\n' $$(call $(2),$(1)) | grep . | sed 's|.*/||; s|\.case$$$$||' \
	  > $(COV_DATA)/$(1)/cases.list
	@printf '%s\n' $$(call $(2),$(1)) | grep . | xargs -P $(COV_JOBS) -I CASE sh -c \
	  'name=$(COV_DATA)/$(1)/$$$$(basename CASE .case); \
	   timeout 1800 $(COV_DIR)/$(1)/Vtop $(COV_RUN) +case=CASE \
	     +verilator+coverage+file+$$$$name.dat > $$$$name.log 2>&1; \
	   echo "$$$$(basename CASE .case) $$$$?" >> $(COV_DATA)/$(1)/cases.rc'
endef
$(foreach build,$(COV_BUILDS),$(eval $(call cov_run,$(build),top_cases)))

# -----------------------------------------------------------------------------
# Unit testbenches
# -----------------------------------------------------------------------------

# Built with the flags of their own fragments. The unit test of the CRC
# function is left out because a package function carries no line points.
COV_UNIT_DIR := $(abspath $(COV_DIR))/unit

$(COV_UNIT_DIR)/ram/ram_tb: $(COV_RTL) $(wildcard dv/unit/ram/*)
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) --coverage-line -Mdir $(@D) -o ram_tb \
	  --top-module ram_tb $(UNIT_RAM_SRCS) > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

# The APB cover points are bound into lps_csr, so that the accesses of this
# testbench during a core reset count as well.
$(COV_UNIT_DIR)/csr_%/csr_tb: $(COV_RTL) $(wildcard dv/unit/csr/*) $(COV_APB_SV)
	mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) --coverage-line --coverage-user -Mdir $(@D) -o csr_tb \
	  --top-module csr_tb -GENGINES=$(CSR_ENGINES_$*) rtl/lps_lint.vlt $(CSR_SRCS) $(COV_APB_SV) \
	  > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

$(COV_UNIT_DIR)/link/link_rx_tb: $(COV_RTL) $(wildcard dv/unit/csr/*)
	mkdir -p $(@D)
	$(VERILATOR) $(CSR_VFLAGS) --coverage-line -Mdir $(@D) -o link_rx_tb --top-module link_rx_tb \
	  rtl/lps_lint.vlt $(LINK_SRCS) > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

$(COV_UNIT_DIR)/voq_%/voq_image_tb: $(COV_RTL) $(wildcard dv/unit/voq_image/*)
	mkdir -p $(@D)
	$(VERILATOR) $(VOQ_VFLAGS) --coverage-line -Mdir $(@D) -o voq_image_tb \
	  --top-module voq_image_tb -GENGINES=$(VOQ_ENGINES_$*) rtl/lps_lint.vlt $(VOQ_SRCS) \
	  > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

COV_UNIT_BINS := $(COV_UNIT_DIR)/ram/ram_tb $(COV_UNIT_DIR)/link/link_rx_tb \
                 $(foreach build,$(COV_BUILDS),$(COV_UNIT_DIR)/csr_$(build)/csr_tb \
                   $(COV_UNIT_DIR)/voq_$(build)/voq_image_tb)

# A failing sequence stops before its data file is written, so the known
# failures of the VOQ image testbench are left out and named in the report.
cov_voq_known     = $(shell grep -v '^\#' $(VOQ_TB_DIR)/known_failures.txt | cut -f1)
cov_voq_sequences = $(filter-out $(cov_voq_known),$(VOQ_SEQUENCES))

# one line per run: name, binary and its arguments
cov_unit_runs = \
  ram $(COV_UNIT_DIR)/ram/ram_tb +seed=1; \
  link_rx $(COV_UNIT_DIR)/link/link_rx_tb; \
  $(foreach build,$(COV_BUILDS), \
    csr_$(build) $(COV_UNIT_DIR)/csr_$(build)/csr_tb +seed=$(CSR_SEED); \
    $(foreach sequence,$(cov_voq_sequences), \
      voq_$(build)_$(sequence) $(COV_UNIT_DIR)/voq_$(build)/voq_image_tb +sequence=$(sequence);))

coverage-unit: $(COV_UNIT_BINS)
	@rm -rf $(COV_DATA)/unit && mkdir -p $(COV_DATA)/unit
	@printf '%s\n' '$(cov_unit_runs)' | tr ';' '\n' | sed 's/^ *//' | grep . \
	  > $(COV_DATA)/unit/runs.list
	@cut -d' ' -f1 $(COV_DATA)/unit/runs.list > $(COV_DATA)/unit/cases.list
	@printf '%s\n' $(cov_voq_known) | grep . | sed 's/$$/ (known failure of voq_image)/' \
	  > $(COV_DATA)/unit/left.list || true
	@xargs -P $(COV_JOBS) -L 1 sh -c \
	  'name=$$0; (cd $(COV_DATA)/unit && timeout 600 "$$@" $(COV_RUN) \
	     +verilator+coverage+file+$$name.dat > $$name.log 2>&1); \
	   echo "$$name $$?" >> $(COV_DATA)/unit/cases.rc' \
	  < $(COV_DATA)/unit/runs.list

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

# The merge is by source line, so the unit runs add to the top-level figures.
# Cover points are reported per build, and the unit column holds the APB
# points of the register block testbench. The counts taken at the start of
# reset (*.start) give the second set of totals.
coverage: $(addprefix coverage-top-,$(COV_BUILDS)) coverage-unit
	$(foreach build,$(COV_BUILDS) unit,$(VERILATOR_COVERAGE) --write $(COV_DIR)/$(build).dat \
	  $$(ls $(COV_DATA)/$(build)/*.dat) &&) true
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/all.dat $(COV_BUILDS:%=$(COV_DIR)/%.dat) \
	  $(COV_DIR)/unit.dat
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/start.dat $$(ls $(COV_BUILDS:%=$(COV_DATA)/%/*.start))
	$(VERILATOR_COVERAGE) --write-info $(COV_DIR)/all.info $(COV_DIR)/all.dat
	python3 $(COV_REPORT) --info $(COV_DIR)/all.info --merged $(COV_DIR)/all.dat \
	  --start $(COV_DIR)/start.dat \
	  --data $(COV_DATA) --runs $(COV_BUILDS) unit \
	  --points $(foreach build,$(COV_BUILDS) unit,$(build)=$(COV_DIR)/$(build).dat) \
	  --exclusions $(COV_EXCLUDE) --rtl $(sort $(wildcard rtl/*.sv)) --target $(COV_TARGET) \
	  > $(COV_DIR)/report.txt; status=$$?; cat $(COV_DIR)/report.txt; exit $$status

# -----------------------------------------------------------------------------
# Ingress traffic manager
# -----------------------------------------------------------------------------

# The two 8-output test builds are built again from the sources and flags of
# dv/itm.mk, with the ITM cover points, and reported apart from the scheduler
# over rtl/lps_itm_*.sv. The testbench sources are listed here by wildcard,
# because dv/itm.mk is read after this file.
COV_ITM_BUILDS  := itm_iq8 itm_cioq8
COV_ITM_SV      := $(COV_SRC_DIR)/lps_cover_itm.sv
COV_ITM_EXCLUDE := $(COV_SRC_DIR)/itm_exclusions.tsv
COV_ITM_DIR     := $(COV_DIR)/itm
COV_ITM_DEPS    := $(wildcard rtl/*.sv rtl/*.f $(addprefix dv/itm/tb/*.,sv cpp h) \
                     $(addprefix dv/itm/model/*.,cpp h) dv/tb/*.cpp dv/tb/*.h dv/model/*.cpp \
                     dv/model/*.h sw/*.h) $(COV_ITM_SV) $(COV_CPP)

# With block splitting off, the grant B lookup of lps_itm_fetch reads as a
# combinational loop (UNOPTFLAT). Verilator settles such a block by repeated
# evaluation, so the warning costs only speed and is waived here.
COV_ITM_FLAGS   := $(COV_FLAGS) -Wno-UNOPTFLAT

.PHONY: coverage-itm $(addprefix coverage-top-,$(COV_ITM_BUILDS))

$(COV_ITM_BUILDS:%=$(COV_DIR)/%/Vtop): $(COV_DIR)/%/Vtop: $(COV_ITM_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(ITM_VFLAGS) $(COV_ITM_FLAGS) -Mdir $(@D) \
	  -CFLAGS -DLPS_ITM_GRANTS=$(ITM_GRANTS_$*) -CFLAGS -DLPS_ITM_OUTPUTS=$(ITM_OUTPUTS_$*) \
	  -CFLAGS -DLPS_ENGINES=$(ITM_GRANTS_$*) -CFLAGS -DLPS_PORTS=8 \
	  -CFLAGS -DLPS_ITM_BUILD_NAME=\\\"$*\\\" -CFLAGS -DLPS_BUILD_NAME=\\\"$*\\\" \
	  rtl/lps_lint.vlt $(ITM_RTL_$*) $(COV_ITM_SV) $(abspath $(ITM_SRCS) $(COV_CPP)) \
	  > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

$(foreach build,$(COV_ITM_BUILDS),$(eval $(call cov_run,$(build),itm_cases)))

coverage: coverage-itm

coverage-itm: $(addprefix coverage-top-,$(COV_ITM_BUILDS))
	@mkdir -p $(COV_ITM_DIR)
	$(foreach build,$(COV_ITM_BUILDS),$(VERILATOR_COVERAGE) --write $(COV_ITM_DIR)/$(build).dat \
	  $$(ls $(COV_DATA)/$(build)/*.dat) &&) true
	$(VERILATOR_COVERAGE) --write $(COV_ITM_DIR)/all.dat $(COV_ITM_BUILDS:%=$(COV_ITM_DIR)/%.dat)
	$(VERILATOR_COVERAGE) --write $(COV_ITM_DIR)/start.dat $$(ls $(COV_ITM_BUILDS:%=$(COV_DATA)/%/*.start))
	$(VERILATOR_COVERAGE) --write-info $(COV_ITM_DIR)/all.info $(COV_ITM_DIR)/all.dat
	python3 $(COV_REPORT) --info $(COV_ITM_DIR)/all.info --merged $(COV_ITM_DIR)/all.dat \
	  --start $(COV_ITM_DIR)/start.dat \
	  --data $(COV_DATA) --runs $(COV_ITM_BUILDS) \
	  --points $(foreach build,$(COV_ITM_BUILDS),$(build)=$(COV_ITM_DIR)/$(build).dat) \
	  --exclusions $(COV_ITM_EXCLUDE) --rtl $(sort $(wildcard rtl/lps_itm_*.sv)) --target $(COV_TARGET) \
	  > $(COV_ITM_DIR)/report.txt; status=$$?; cat $(COV_ITM_DIR)/report.txt; exit $$status
