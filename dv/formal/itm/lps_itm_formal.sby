# =============================================================================
# lps_itm_formal.sby : page ownership and cell order proofs
# =============================================================================

# page_owner, order_fetch_iq and order_fetch_prove are unbounded proofs by
# k-induction. order_qm is bounded, because neither k-induction nor PDR
# closed it within the time limit, and order_fetch is the bounded run of
# order_fetch_prove that make formal runs. A failed, undecided or timed-out
# task fails its make target.
[tasks]
page_owner
order_qm
order_fetch: fetch_grants2
order_fetch_iq
order_fetch_prove: fetch_grants2

[options]
page_owner: mode prove
page_owner: depth 12
order_qm: mode bmc
order_qm: depth 23
order_fetch: mode bmc
order_fetch: depth 21
order_fetch_iq: mode prove
order_fetch_iq: depth 3
order_fetch_prove: mode prove
order_fetch_prove: depth 3
timeout 420
order_fetch_iq: timeout 1500
order_fetch_prove: timeout 3600

[engines]
page_owner: smtbmc yices
order_qm: abc bmc3
order_fetch: abc bmc3
order_fetch_iq: smtbmc boolector
order_fetch_prove: smtbmc boolector

[script]
page_owner: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_itm_pkg.sv lps_ram_1rw.sv lps_itm_qm_link.sv lps_itm_qm_pages.sv lps_itm_formal_pages.sv --top lps_itm_formal_pages
order_qm: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_itm_pkg.sv lps_ram_1rw.sv lps_itm_qm_link.sv lps_itm_qm_pages.sv lps_itm_qm_records.sv lps_itm_qm_claims.sv lps_itm_qm_counts.sv lps_itm_qm_pointers.sv lps_itm_qm.sv lps_itm_formal_order.sv --top lps_itm_formal_order
order_fetch_iq: read_slang -DFORMAL -DSYNTHESIS -G GRANTS=1 lps_pkg.sv lps_itm_pkg.sv lps_rr_arb.sv lps_itm_fetch_counts.sv lps_itm_fetch_cache_model.sv lps_itm_fetch.sv lps_itm_formal_depart.sv --top lps_itm_formal_depart
fetch_grants2: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_itm_pkg.sv lps_rr_arb.sv lps_itm_fetch_counts.sv lps_itm_fetch_cache_model.sv lps_itm_fetch.sv lps_itm_formal_depart.sv --top lps_itm_formal_depart
page_owner: prep -top lps_itm_formal_pages
order_qm: prep -top lps_itm_formal_order
fetch_grants2: prep -top lps_itm_formal_depart
order_fetch_iq: prep -top lps_itm_formal_depart
# The induction helper slows the bounded run and is checked in the Verilator run.
order_fetch: chformal -assert -remove lps_itm_formal_depart/a_induction_helper

[files]
../../../rtl/lps_pkg.sv
../../../rtl/lps_itm_pkg.sv
../../../rtl/lps_ram_1rw.sv
../../../rtl/lps_rr_arb.sv
../../../rtl/lps_itm_qm_link.sv
../../../rtl/lps_itm_qm_pages.sv
../../../rtl/lps_itm_qm_records.sv
../../../rtl/lps_itm_qm_claims.sv
../../../rtl/lps_itm_qm_counts.sv
../../../rtl/lps_itm_qm_pointers.sv
../../../rtl/lps_itm_qm.sv
../../../rtl/lps_itm_fetch_counts.sv
../../../rtl/lps_itm_fetch.sv
lps_itm_fetch_cache_model.sv
lps_itm_formal_pages.sv
lps_itm_formal_order.sv
lps_itm_formal_depart.sv
