# =============================================================================
# formal.mk : SymbiYosys proofs and their Verilator run
# =============================================================================

SBY ?= sby

FORMAL_DIR    := $(abspath $(BUILD))/formal
FORMAL_SBY    := dv/formal/lps_formal.sby
FORMAL_TASKS  := one_to_one count_safety one_to_one_two_engines count_safety_two_engines \
                 diagonal service_bound service_cover \
                 diagonal_two_engines service_bound_two_engines service_cover_two_engines
FORMAL_RTL    := rtl/lps_pkg.sv rtl/lps_rr_arb.sv rtl/lps_req.sv rtl/lps_match.sv
FORMAL_SRCS   := $(FORMAL_RTL) dv/formal/lps_formal_harness.sv
FORMAL_SEEDS  := formal-granite formal-harbor formal-lantern formal-meadow
FORMAL_VFLAGS := --binary --assert --timing --timescale 1ps/1ps -Wall \
                 --x-initial unique --x-assign unique -j $(JOBS)

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_TASKS))
formal: $(addprefix formal-,$(FORMAL_TASKS)) formal-sim

# -----------------------------------------------------------------------------
# proofs
# -----------------------------------------------------------------------------

# sby exits non-zero on a failed, undecided or timed-out proof. Each task gets
# its own folder, because tasks started together in one folder race on the
# status database that sby keeps there.
$(addprefix formal-,$(FORMAL_TASKS)): formal-%: $(FORMAL_SBY) $(FORMAL_SRCS)
	@mkdir -p $(FORMAL_DIR)/$*
	@start=$$(date +%s); \
	cd $(dir $(FORMAL_SBY)) && \
	  $(SBY) -f --prefix $(abspath $(FORMAL_DIR))/$*/lps_formal $(notdir $(FORMAL_SBY)) $* \
	  > $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	rc=$$?; \
	status=$$(cat $(FORMAL_DIR)/$*/lps_formal_$*/status 2>/dev/null | cut -d' ' -f1); \
	echo "formal $*: $${status:-ERROR} in $$(( $$(date +%s) - start )) s (sby rc $$rc)"; \
	[ $$rc -eq 0 ] && [ "$$status" = PASS ] || { tail -20 $(FORMAL_DIR)/$*.log; exit 1; }

# -----------------------------------------------------------------------------
# Verilator run of the same harness with the concurrent properties
# -----------------------------------------------------------------------------

# one binary per engine count
FORMAL_ENGINES := 1 2

$(FORMAL_DIR)/sim/%/lps_formal_tb: $(FORMAL_SRCS) dv/formal/lps_formal_tb.sv rtl/lps_lint.vlt dv/formal/lps_formal.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(FORMAL_VFLAGS) -Mdir $(@D) -o lps_formal_tb --top-module lps_formal_tb -GENGINES=$* \
	  rtl/lps_lint.vlt dv/formal/lps_formal.vlt $(FORMAL_SRCS) dv/formal/lps_formal_tb.sv > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

# One target per build and seed, so that make -j runs them side by side
FORMAL_RUNS := $(foreach engines,$(FORMAL_ENGINES),$(addprefix formal-sim-$(engines)-,$(FORMAL_SEEDS)))

define formal_sim_runs
$(addprefix formal-sim-$(1)-,$(FORMAL_SEEDS)): formal-sim-$(1)-%: $(FORMAL_DIR)/sim/$(1)/lps_formal_tb
	@start=$$$$(date +%s); \
	log=$(FORMAL_DIR)/sim/$(1)/$$*.log; \
	$(FORMAL_DIR)/sim/$(1)/lps_formal_tb +verilator+rand+reset+2 +seed=$$* > $$$$log 2>&1; \
	rc=$$$$?; \
	grep -q "^PASS formal_tb $$*:" $$$$log && [ $$$$rc -eq 0 ] || \
	  { tail -20 $$$$log; echo "formal-sim $$*, $(1) engines: FAIL"; exit 1; }; \
	echo "$$$$(grep '^PASS formal_tb' $$$$log) in $$$$(( $$$$(date +%s) - start )) s"
endef

$(foreach engines,$(FORMAL_ENGINES),$(eval $(call formal_sim_runs,$(engines))))

.PHONY: $(FORMAL_RUNS)
formal-sim: $(FORMAL_RUNS)
	@echo "formal-sim: $(words $(FORMAL_SEEDS)) seeds on $(words $(FORMAL_ENGINES)) builds passed"
