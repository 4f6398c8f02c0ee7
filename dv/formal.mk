# =============================================================================
# formal.mk : SymbiYosys proofs and their Verilator run
# =============================================================================

SBY ?= sby

FORMAL_DIR    := $(BUILD)/formal
FORMAL_SBY    := dv/formal/lps_formal.sby
FORMAL_TASKS  := one_to_one count_safety diagonal service_bound service_cover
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

# sby exits non-zero on a failed, undecided or timed-out proof
$(addprefix formal-,$(FORMAL_TASKS)): formal-%: $(FORMAL_SBY) $(FORMAL_SRCS)
	@mkdir -p $(FORMAL_DIR)
	@start=$$(date +%s); \
	cd $(dir $(FORMAL_SBY)) && \
	  $(SBY) -f --prefix $(abspath $(FORMAL_DIR))/lps_formal $(notdir $(FORMAL_SBY)) $* \
	  > $(abspath $(FORMAL_DIR))/$*.log 2>&1; \
	rc=$$?; \
	status=$$(cat $(FORMAL_DIR)/lps_formal_$*/status 2>/dev/null | cut -d' ' -f1); \
	echo "formal $*: $${status:-ERROR} in $$(( $$(date +%s) - start )) s (sby rc $$rc)"; \
	[ $$rc -eq 0 ] && [ "$$status" = PASS ] || { tail -20 $(FORMAL_DIR)/$*.log; exit 1; }

# -----------------------------------------------------------------------------
# Verilator run of the same harness with the concurrent properties
# -----------------------------------------------------------------------------

$(FORMAL_DIR)/sim/lps_formal_tb: $(FORMAL_SRCS) dv/formal/lps_formal_tb.sv rtl/lps_lint.vlt dv/formal/lps_formal.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(FORMAL_VFLAGS) -Mdir $(@D) -o lps_formal_tb --top-module lps_formal_tb \
	  rtl/lps_lint.vlt dv/formal/lps_formal.vlt $(FORMAL_SRCS) dv/formal/lps_formal_tb.sv > $(@D).log 2>&1 || \
	  { tail -50 $(@D).log; exit 1; }

formal-sim: $(FORMAL_DIR)/sim/lps_formal_tb
	@start=$$(date +%s); \
	for seed in $(FORMAL_SEEDS); do \
	  $< +verilator+rand+reset+2 +seed=$$seed > $(FORMAL_DIR)/sim/$$seed.log 2>&1; \
	  rc=$$?; \
	  grep -q "^PASS formal_tb $$seed:" $(FORMAL_DIR)/sim/$$seed.log && [ $$rc -eq 0 ] || \
	    { tail -20 $(FORMAL_DIR)/sim/$$seed.log; echo "formal-sim $$seed: FAIL"; exit 1; }; \
	  grep "^PASS formal_tb" $(FORMAL_DIR)/sim/$$seed.log; \
	done; \
	echo "formal-sim: $(words $(FORMAL_SEEDS)) seeds in $$(( $$(date +%s) - start )) s"
