# =============================================================================
# synth.mk : ASAP7 synthesis and slow-corner timing
# =============================================================================

SYN_DIR             := $(abspath $(BUILD))/synth
SYN_SDC             := $(abspath syn/lps_asap7.sdc)
SYN_STA             ?= sta
SYN_BUILDS          := iq64 cioq2

SYN_SOURCES_iq64    := $(abspath $(shell cat rtl/lps_iq64.f))
SYN_SOURCES_cioq2   := $(abspath $(shell cat rtl/lps_cioq2.f))
SYN_SOURCES_slice   := $(abspath rtl/lps_pkg.sv rtl/lps_rr_arb.sv syn/lps_match_slice.sv)
SYN_TOP_iq64        := lps_iq64_top
SYN_TOP_cioq2       := lps_cioq2_top
SYN_TOP_slice       := lps_match_slice

# the same slice cut down to the accept arbiters of input 63
SYN_SOURCES_input63 := $(SYN_SOURCES_slice)
SYN_TOP_input63     := lps_match_slice
SYN_PARAMS_input63  := INPUTS 1

# units of the IQ64 build at full size, for when the whole design is too large
SYN_UNITS           := link_rx voq_image credit req match align grant_tx csr
$(foreach unit,$(SYN_UNITS),$(eval SYN_SOURCES_$(unit) := $(SYN_SOURCES_iq64)))
$(foreach unit,$(SYN_UNITS),$(eval SYN_TOP_$(unit) := lps_$(unit)))

# the matching units in the CIOQ2 configuration, through the wrappers
SYN_CIOQ2_UNITS     := credit_cioq2 req_cioq2 match_cioq2
$(foreach unit,$(SYN_CIOQ2_UNITS),$(eval SYN_SOURCES_$(unit) := $(SYN_SOURCES_cioq2) $(abspath syn/lps_cioq2_units.sv)))
$(foreach unit,$(SYN_CIOQ2_UNITS),$(eval SYN_TOP_$(unit) := lps_$(unit)))

# 8-port units through the layout wrappers, to time them before placement
SYN_SMALL_UNITS     := match_cioq8 csr_iq8 align_iq8 grant_tx_cioq8 credit_iq8 req_iq8 \
                       req_cioq8 match_iq8
$(foreach unit,$(SYN_SMALL_UNITS),$(eval SYN_SOURCES_$(unit) := $(SYN_SOURCES_iq64) $(abspath syn/lps_pnr_units.sv)))
$(foreach unit,$(SYN_SMALL_UNITS),$(eval SYN_TOP_$(unit) := lps_$(unit)))

# ingress traffic manager builds
SYN_ITM_BUILDS      := itm_iq itm_cioq2
$(foreach build,$(SYN_ITM_BUILDS),$(eval SYN_SOURCES_$(build) := $(abspath $(shell cat rtl/lps_$(build).f))))
$(foreach build,$(SYN_ITM_BUILDS),$(eval SYN_TOP_$(build) := lps_$(build)_top))

# The card keeps short queues of whole beats and cells in flops (the packet
# queue of lps_itm_rx is 8 x 544 bits, the cell registers of the packer 2 x
# 2,048). Yosys reports them as memories, so the flow's guard against large
# inferred RAMs is raised for these builds. Every real RAM is a wrapper macro.
$(foreach build,$(SYN_ITM_BUILDS),$(eval SYN_VARS_$(build) := SYNTH_MEMORY_MAX_BITS=8192))

SYN_DESIGNS         := $(SYN_BUILDS) $(SYN_UNITS) $(SYN_CIOQ2_UNITS) $(SYN_SMALL_UNITS) \
                       $(SYN_ITM_BUILDS) slice input63

# The flow is run with a clean make environment, because this make's own
# command-line variables would otherwise reach it through MAKEFLAGS. abc can
# hang on a long TMPDIR, so /tmp is used.
syn_flow = cd $(SYN_DIR)/$(1) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
           make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/$(1)/config.mk \
           SYN_TOP=$(SYN_TOP_$(1)) SYN_NAME=$(1) SYN_SDC=$(SYN_SDC) \
           SYN_SOURCES="$(SYN_SOURCES_$(1))" SYN_PARAMS="$(SYN_PARAMS_$(1))" $(SYN_VARS_$(1))

syn_results = $(SYN_DIR)/$(1)/results/asap7/$(1)/base

.PHONY: synth synth-itm synth-report $(addprefix synth-,$(SYN_DESIGNS)) $(addprefix synth-sta-,$(SYN_DESIGNS))

# -----------------------------------------------------------------------------
# Both builds, one synthesis at a time
# -----------------------------------------------------------------------------

synth:
	$(MAKE) synth-iq64
	$(MAKE) synth-cioq2
	$(MAKE) synth-report

synth-itm:
	$(MAKE) synth-itm_iq
	$(MAKE) synth-itm_cioq2
	python3 syn/synth_report.py $(addprefix $(SYN_DIR)/,$(SYN_ITM_BUILDS))

synth-report:
	python3 syn/synth_report.py $(addprefix $(SYN_DIR)/,$(SYN_BUILDS))

# -----------------------------------------------------------------------------
# One design: flow synthesis, then OpenSTA at the slow corner
# -----------------------------------------------------------------------------

$(addprefix synth-,$(SYN_DESIGNS)): synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_DIR)/$*
	cp syn/asap7.cfg $(SYN_DIR)/$*/config.mk
	$(call syn_flow,$*) synth
	$(MAKE) synth-sta-$*

# timing only, on the netlist of the last flow run
$(addprefix synth-sta-,$(SYN_DESIGNS)): synth-sta-%:
	$(call syn_flow,$*) print-LIB_FILES | sed -n 's/^LIB_FILES: //p' > $(SYN_DIR)/$*/libs.txt
	SYN_LIBS="$$(cat $(SYN_DIR)/$*/libs.txt)" \
	SYN_NETLIST=$(call syn_results,$*)/1_2_yosys.v \
	SYN_TOP=$(SYN_TOP_$*) SYN_SDC=$(SYN_SDC) \
	SYN_REPORT=$(SYN_DIR)/$*/timing.rpt \
	  $(SYN_STA) -no_init -no_splash -exit syn/sta.tcl > $(SYN_DIR)/$*/sta.log 2>&1 || \
	  { tail -20 $(SYN_DIR)/$*/sta.log; exit 1; }
	python3 syn/synth_report.py $(SYN_DIR)/$*
