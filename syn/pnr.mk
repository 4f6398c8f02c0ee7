# =============================================================================
# pnr.mk : ASAP7 unit layout at both corners
# =============================================================================

PNR_DIR             := $(abspath $(BUILD))/pnr
PNR_SDC             := $(abspath syn/lps_asap7.sdc)
PNR_STA             := $(abspath syn/pnr_sta.tcl)
PNR_REPAIR          := $(abspath syn/pnr_repair.tcl)
PNR_SOURCES_FULL    := $(abspath $(shell cat rtl/lps_iq64.f))
PNR_SOURCES_SMALL   := $(PNR_SOURCES_FULL) $(abspath syn/lps_pnr_units.sv)

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# IQ64 units that stay under about 17,000 cells, at full size
PNR_FULL_UNITS      := voq_bank link_rx

# matrix units, delay lines, grant words and the VOQ image through the 8-port
# wrappers
PNR_SMALL_UNITS     := match_cioq8 csr_iq8 align_iq8 grant_tx_cioq8 credit_iq8 req_iq8 \
                       req_cioq8 match_iq8 voq_image_iq8

# the order in which make pnr runs them. voq_image_iq8 runs last, because its
# router takes about 19 GB.
PNR_UNITS           := match_cioq8 csr_iq8 voq_bank align_iq8 grant_tx_cioq8 credit_iq8 \
                       req_iq8 req_cioq8 match_iq8 link_rx voq_image_iq8

$(foreach unit,$(PNR_FULL_UNITS),$(eval PNR_SOURCES_$(unit) := $(PNR_SOURCES_FULL)))
$(foreach unit,$(PNR_SMALL_UNITS),$(eval PNR_SOURCES_$(unit) := $(PNR_SOURCES_SMALL)))
$(foreach unit,$(PNR_UNITS),$(eval PNR_TOP_$(unit) := lps_$(unit)))

# -----------------------------------------------------------------------------
# Floorplans
# -----------------------------------------------------------------------------

# flow variables given per unit on the flow command line
PNR_MACROS          := MACRO_PLACEMENT_TCL=$(abspath syn/pnr_macros.tcl)

# the 8-port units are small and port-heavy
$(foreach unit,$(PNR_SMALL_UNITS),$(eval PNR_ARGS_$(unit) := CORE_UTILIZATION=30))

# lps_credit holds no flops in IQ configurations. Its 966 ports need about
# 93 um of perimeter, which its 362 cells do not give at 30%.
PNR_ARGS_credit_iq8 := CORE_UTILIZATION= DIE_AREA="0 0 40 40" CORE_AREA="2 2 38 38"

# lps_align_iq8 gets a die with room for a row of register files and a row of
# single-port RAMs, placed by pnr_macros.tcl.
PNR_ARGS_align_iq8  := CORE_UTILIZATION= DIE_AREA="0 0 120 120" CORE_AREA="2 2 118 118" $(PNR_MACROS)

# -----------------------------------------------------------------------------
# Flow
# -----------------------------------------------------------------------------

# As in synth.mk, the flow gets a clean make environment and a short TMPDIR.
# NUM_CORES given to this make overrides the thread count of pnr.cfg.
pnr_flow = cd $(PNR_DIR)/$(1) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp $(2) \
           make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_DIR)/$(1)/config.mk \
           SYN_TOP=$(PNR_TOP_$(1)) SYN_NAME=$(1) SYN_SDC=$(PNR_SDC) \
           SYN_SOURCES="$(PNR_SOURCES_$(1))" SYN_PARAMS= LPS_PORT_REFERENCE=1 \
           PRE_CTS_TCL=$(PNR_REPAIR) PRE_GLOBAL_ROUTE_TCL=$(PNR_REPAIR) $(PNR_ARGS_$(1)) \
           $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

.PHONY: pnr pnr-report $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-sta-,$(PNR_UNITS))

# The units run one after the other, to keep the layout to one run on the
# shared machine. A failed unit does not stop the others, and the summary
# then fails on its missing report.
pnr:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report && exit $$status

pnr-report:
	python3 syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

# -----------------------------------------------------------------------------
# One unit: the whole flow from a clean folder, then the summary
# -----------------------------------------------------------------------------

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	cat syn/asap7.cfg syn/pnr.cfg > $(PNR_DIR)/$*/config.mk
	$(call pnr_flow,$*,/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt) finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(MAKE) pnr-sta-$*

# report only, on the last routed design
$(addprefix pnr-sta-,$(PNR_UNITS)): pnr-sta-%:
	rm -f $(PNR_DIR)/$*/pnr.rpt
	$(call pnr_flow,$*) run RUN_SCRIPT=$(PNR_STA) PNR_REPORT=$(PNR_DIR)/$*/pnr.rpt \
	  > $(PNR_DIR)/$*/sta.log 2>&1 || { tail -20 $(PNR_DIR)/$*/sta.log; exit 1; }
	python3 syn/pnr_report.py $(PNR_DIR)/$*

# =============================================================================
# Reset distribution probe
# =============================================================================

# Two runs of lps_reset_probe on a die of the full block size, with the
# leaves of every copy spread over all four edges by fixed pins. reset_probe releases
# the leaves through lps_reset, and reset_probe_port from the rst_n port as
# the core did before it. They are not part of make pnr.
PNR_PROBES          := reset_probe reset_probe_port
PNR_PROBE_SOURCES   := $(abspath rtl/lps_pkg.sv rtl/lps_reset.sv syn/lps_reset_probe.sv)
# The die is square. 730 um is the IQ64 estimate. At the CIOQ2 estimate of
# 900 um the detailed router passed 5 GB at the start of its first pass. At
# 730 um on two threads it reached 20% of its first pass after 17 min at
# 5.0 GB, which puts that pass alone at about 85 min.
PNR_PROBE_EDGE      ?= 730
PNR_PROBE_CORE      := $(shell expr $(PNR_PROBE_EDGE) - 2)
PNR_PROBE_FLOOR     := CORE_UTILIZATION= DIE_AREA="0 0 $(PNR_PROBE_EDGE) $(PNR_PROBE_EDGE)" \
                       CORE_AREA="2 2 $(PNR_PROBE_CORE) $(PNR_PROBE_CORE)" \
                       IO_CONSTRAINTS=$(abspath syn/reset_probe_pins.tcl)

# The probes get no power grid. On this die the pin access of the detailed
# router passed 5 GB with the platform grid, and with its M1 and M2 rails
# alone, against 1.5 GB without a grid. Their PDN script keeps only the
# global connections and the voltage domain of the platform script.
PNR_PROBE_PDN       := $(FLOW_HOME)/platforms/asap7/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

$(foreach probe,$(PNR_PROBES),$(eval PNR_SOURCES_$(probe) := $(PNR_PROBE_SOURCES)))
$(foreach probe,$(PNR_PROBES),$(eval PNR_TOP_$(probe) := lps_$(probe)))
# Without a grid the IR drop analysis of the final report fails its
# connectivity check (PSM-0069), so it is switched off for the probes.
PNR_PROBE_NO_IR     := PWR_NETS_VOLTAGES= GND_NETS_VOLTAGES=

$(foreach probe,$(PNR_PROBES),$(eval PNR_ARGS_$(probe) = $(PNR_PROBE_FLOOR) $(PNR_PROBE_NO_IR) \
                                      PDN_TCL=$$(PNR_DIR)/$(probe)/pdn.tcl))

.PHONY: pnr-probes pnr-probes-report $(addprefix pnr-,$(PNR_PROBES)) \
        $(addprefix pnr-sta-,$(PNR_PROBES))

pnr-probes:
	@status=0; \
	for probe in $(PNR_PROBES); do \
	  $(MAKE) --no-print-directory pnr-$$probe || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-probes-report && exit $$status

pnr-probes-report:
	python3 syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_PROBES))

# same steps as a unit
$(addprefix pnr-,$(PNR_PROBES)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	cat syn/asap7.cfg syn/pnr.cfg > $(PNR_DIR)/$*/config.mk
	sed -n '1,/^set_voltage_domain/p' $(PNR_PROBE_PDN) > $(PNR_DIR)/$*/pdn.tcl
	$(call pnr_flow,$*,/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt) finish \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(MAKE) pnr-sta-$*

$(addprefix pnr-sta-,$(PNR_PROBES)): pnr-sta-%:
	rm -f $(PNR_DIR)/$*/pnr.rpt
	$(call pnr_flow,$*) run RUN_SCRIPT=$(PNR_STA) PNR_REPORT=$(PNR_DIR)/$*/pnr.rpt \
	  > $(PNR_DIR)/$*/sta.log 2>&1 || { tail -20 $(PNR_DIR)/$*/sta.log; exit 1; }
	python3 syn/pnr_report.py $(PNR_DIR)/$*

# -----------------------------------------------------------------------------
# Probes to global routing
# -----------------------------------------------------------------------------

# The detailed router of reset_probe covered less than half of its first pass
# in 30 min, so these targets stop after global routing and time the probe on
# parasitics estimated from the global routes. They run in folders of their
# own, which a routed probe run does not remove. PNR_DIR is set per target, so
# pnr_flow and PNR_ARGS follow it.
PNR_GRT_DIR         := $(PNR_DIR)/grt
PNR_PROBE_TREES     := $(abspath syn/reset_probe_trees.tcl)

.PHONY: pnr-grt-probes pnr-grt-probes-report $(addprefix pnr-grt-,$(PNR_PROBES))

pnr-grt-probes:
	@status=0; \
	for probe in $(PNR_PROBES); do \
	  $(MAKE) --no-print-directory pnr-grt-$$probe || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-grt-probes-report && exit $$status

pnr-grt-probes-report:
	python3 syn/pnr_report.py --grt $(addprefix $(PNR_GRT_DIR)/,$(PNR_PROBES))
	@for probe in $(PNR_PROBES); do \
	  echo "$$probe reset trees"; \
	  cat $(PNR_GRT_DIR)/$$probe/trees_grt.rpt || exit 1; \
	done

$(addprefix pnr-grt-,$(PNR_PROBES)): PNR_DIR := $(PNR_GRT_DIR)
$(addprefix pnr-grt-,$(PNR_PROBES)): pnr-grt-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/$*
	mkdir -p $(PNR_DIR)/$*
	cat syn/asap7.cfg syn/pnr.cfg > $(PNR_DIR)/$*/config.mk
	sed -n '1,/^set_voltage_domain/p' $(PNR_PROBE_PDN) > $(PNR_DIR)/$*/pdn.tcl
	$(call pnr_flow,$*,/usr/bin/time -v -o $(PNR_DIR)/$*/time.txt) grt \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$*/flow.log; exit 1; }
	$(call pnr_flow,$*) run RUN_SCRIPT=$(PNR_STA) PNR_STAGE=grt \
	  PNR_REPORT=$(PNR_DIR)/$*/pnr_grt.rpt \
	  > $(PNR_DIR)/$*/sta.log 2>&1 || { tail -20 $(PNR_DIR)/$*/sta.log; exit 1; }
	$(call pnr_flow,$*) run RUN_SCRIPT=$(PNR_PROBE_TREES) \
	  PNR_REPORT=$(PNR_DIR)/$*/trees_grt.rpt \
	  > $(PNR_DIR)/$*/trees.log 2>&1 || { tail -20 $(PNR_DIR)/$*/trees.log; exit 1; }
	python3 syn/pnr_report.py --grt $(PNR_DIR)/$*
	cat $(PNR_DIR)/$*/trees_grt.rpt
