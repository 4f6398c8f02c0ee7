# =============================================================================
# lps_itm_formal.sby : page ownership and cell order proofs
# =============================================================================

# page_owner is an unbounded proof by k-induction. The order tasks are
# bounded, because neither k-induction nor PDR closed them within the time
# limit. A failed, undecided or timed-out task fails make formal-itm.
[tasks]
page_owner
order_qm
order_fetch
order_fetch_iq

[options]
page_owner: mode prove
page_owner: depth 12
order_qm: mode bmc
order_qm: depth 23
order_fetch: mode bmc
order_fetch: depth 21
order_fetch_iq: mode bmc
order_fetch_iq: depth 30
timeout 420

[engines]
page_owner: smtbmc yices
order_qm: abc bmc3
order_fetch: abc bmc3
order_fetch_iq: abc bmc3

[script]
page_owner: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_itm_pkg.sv lps_ram_1rw.sv lps_itm_qm_link.sv lps_itm_qm_pages.sv lps_itm_formal_pages.sv --top lps_itm_formal_pages
order_qm: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_itm_pkg.sv lps_ram_1rw.sv lps_itm_qm_link.sv lps_itm_qm_pages.sv lps_itm_qm_records.sv lps_itm_qm.sv lps_itm_formal_order.sv --top lps_itm_formal_order
order_fetch_iq: read_slang -DFORMAL -DSYNTHESIS -G GRANTS=1 lps_pkg.sv lps_itm_pkg.sv lps_rr_arb.sv lps_itm_fetch_counts.sv lps_itm_fetch_cache_model.sv lps_itm_fetch.sv lps_itm_formal_depart.sv --top lps_itm_formal_depart
order_fetch: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_itm_pkg.sv lps_rr_arb.sv lps_itm_fetch_counts.sv lps_itm_fetch_cache_model.sv lps_itm_fetch.sv lps_itm_formal_depart.sv --top lps_itm_formal_depart
page_owner: prep -top lps_itm_formal_pages
order_qm: prep -top lps_itm_formal_order
order_fetch: prep -top lps_itm_formal_depart
order_fetch_iq: prep -top lps_itm_formal_depart
# The induction helpers slow the bounded runs and are checked in the Verilator run.
order_fetch: chformal -assert -remove lps_itm_formal_depart/a_induction_helper
order_fetch_iq: chformal -assert -remove lps_itm_formal_depart/a_induction_helper

[files]
../../../rtl/lps_pkg.sv
../../../rtl/lps_itm_pkg.sv
../../../rtl/lps_ram_1rw.sv
../../../rtl/lps_rr_arb.sv
../../../rtl/lps_itm_qm_link.sv
../../../rtl/lps_itm_qm_pages.sv
../../../rtl/lps_itm_qm_records.sv
../../../rtl/lps_itm_qm.sv
../../../rtl/lps_itm_fetch_counts.sv
../../../rtl/lps_itm_fetch.sv
lps_itm_fetch_cache_model.sv
lps_itm_formal_pages.sv
lps_itm_formal_order.sv
lps_itm_formal_depart.sv
