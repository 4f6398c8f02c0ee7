# =============================================================================
# itm_formal.mk : ITM page and order proofs and their Verilator run
# =============================================================================

ITM_FORMAL_DIR   := $(abspath $(BUILD))/formal-itm
ITM_FORMAL_SBY   := dv/formal/itm/lps_itm_formal.sby
ITM_FORMAL_PAGES := page_owner
ITM_FORMAL_ORDER := order_qm order_fetch order_fetch_iq
ITM_FORMAL_LONG  := order_fetch_prove
ITM_FORMAL_TASKS := $(ITM_FORMAL_PAGES) $(ITM_FORMAL_ORDER) $(ITM_FORMAL_LONG)
ITM_FORMAL_RTL   := rtl/lps_pkg.sv rtl/lps_itm_pkg.sv rtl/lps_ram_1rw.sv rtl/lps_rr_arb.sv \
                    rtl/lps_itm_qm_link.sv rtl/lps_itm_qm_pages.sv rtl/lps_itm_qm_records.sv \
                    rtl/lps_itm_qm_claims.sv rtl/lps_itm_qm_counts.sv rtl/lps_itm_qm_pointers.sv \
                    rtl/lps_itm_qm.sv rtl/lps_itm_fetch_counts.sv rtl/lps_itm_fetch.sv
ITM_FORMAL_DV    := dv/formal/itm/lps_itm_fetch_cache_model.sv \
                    dv/formal/itm/lps_itm_formal_pages.sv \
                    dv/formal/itm/lps_itm_formal_order.sv \
                    dv/formal/itm/lps_itm_formal_depart.sv
ITM_FORMAL_SEEDS := itm-formal-amber itm-formal-birch itm-formal-cobalt itm-formal-dune
ITM_FORMAL_VFLAGS := --binary --assert --timing --timescale 1ps/1ps -Wall \
                     --x-initial unique --x-assign unique -j $(if $(filter 1,$(JOBS)),1,2)

.PHONY: formal-itm formal-itm-pages formal-itm-order formal-itm-long formal-itm-sim
formal: formal-itm
formal-itm: formal-itm-pages formal-itm-order formal-itm-sim
formal-itm-pages: $(addprefix formal-itm-,$(ITM_FORMAL_PAGES))
formal-itm-order: $(addprefix formal-itm-,$(ITM_FORMAL_ORDER))

# The unbounded proof with two grants per word takes about 10 CPU minutes, so
# make formal runs its bounded form (order_fetch) and leaves it out.
formal-itm-long: $(addprefix formal-itm-,$(ITM_FORMAL_LONG))

# -----------------------------------------------------------------------------
# proofs
# -----------------------------------------------------------------------------

# sby exits non-zero on a failed, undecided or timed-out task, and the status
# file must read PASS as well. Each task gets its own folder.
.PHONY: $(addprefix formal-itm-,$(ITM_FORMAL_TASKS))
$(addprefix formal-itm-,$(ITM_FORMAL_TASKS)): formal-itm-%: $(ITM_FORMAL_SBY) $(ITM_FORMAL_RTL) $(ITM_FORMAL_DV)
	@mkdir -p $(ITM_FORMAL_DIR)/$*
	@start=$$(date +%s); \
	cd $(dir $(ITM_FORMAL_SBY)) && \
	  $(SBY) -f --prefix $(ITM_FORMAL_DIR)/$*/lps_itm_formal $(notdir $(ITM_FORMAL_SBY)) $* \
	  > $(ITM_FORMAL_DIR)/$*.log 2>&1; \
	rc=$$?; \
	status=$$(cat $(ITM_FORMAL_DIR)/$*/lps_itm_formal_$*/status 2>/dev/null | cut -d' ' -f1); \
	echo "formal-itm $*: $${status:-ERROR} in $$(( $$(date +%s) - start )) s (sby rc $$rc)"; \
	[ $$rc -eq 0 ] && [ "$$status" = PASS ] || { tail -20 $(ITM_FORMAL_DIR)/$*.log; exit 1; }

# -----------------------------------------------------------------------------
# Verilator run of the same harnesses with the concurrent properties
# -----------------------------------------------------------------------------

$(ITM_FORMAL_DIR)/sim/lps_itm_formal_tb: $(ITM_FORMAL_RTL) $(ITM_FORMAL_DV) dv/formal/itm/lps_itm_formal_tb.sv \
                                         rtl/lps_lint.vlt dv/formal/itm/lps_itm_formal.vlt
	mkdir -p $(@D)
	$(VERILATOR) $(ITM_FORMAL_VFLAGS) -Mdir $(@D) -o lps_itm_formal_tb --top-module lps_itm_formal_tb \
	  rtl/lps_lint.vlt dv/formal/itm/lps_itm_formal.vlt $(ITM_FORMAL_RTL) $(ITM_FORMAL_DV) \
	  dv/formal/itm/lps_itm_formal_tb.sv > $(@D).log 2>&1 || { tail -50 $(@D).log; exit 1; }

ITM_FORMAL_RUNS := $(addprefix formal-itm-sim-,$(ITM_FORMAL_SEEDS))

.PHONY: $(ITM_FORMAL_RUNS)
$(ITM_FORMAL_RUNS): formal-itm-sim-%: $(ITM_FORMAL_DIR)/sim/lps_itm_formal_tb
	@start=$$(date +%s); \
	log=$(ITM_FORMAL_DIR)/sim/$*.log; \
	$(ITM_FORMAL_DIR)/sim/lps_itm_formal_tb +verilator+rand+reset+2 +seed=$* > $$log 2>&1; \
	rc=$$?; \
	grep -q "^PASS itm_formal_tb $*:" $$log && [ $$rc -eq 0 ] || \
	  { tail -20 $$log; echo "formal-itm-sim $*: FAIL"; exit 1; }; \
	echo "$$(grep '^PASS itm_formal_tb' $$log) in $$(( $$(date +%s) - start )) s"

formal-itm-sim: $(ITM_FORMAL_RUNS)
	@echo "formal-itm-sim: $(words $(ITM_FORMAL_SEEDS)) seeds passed"
