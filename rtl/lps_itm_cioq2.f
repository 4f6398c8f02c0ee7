rtl/lps_pkg.sv
rtl/lps_itm_pkg.sv
rtl/lps_sync.sv
rtl/lps_slot_timer.sv
rtl/lps_ram_1rw.sv
rtl/lps_ram_1r1w.sv
rtl/lps_rr_arb.sv
rtl/lps_itm_rx.sv
rtl/lps_itm_pack_sweep.sv
rtl/lps_itm_pack_merge.sv
rtl/lps_itm_pack_close.sv
rtl/lps_itm_pack.sv
rtl/lps_itm_qm_link.sv
rtl/lps_itm_qm_pages.sv
rtl/lps_itm_qm_records.sv
rtl/lps_itm_qm_claims.sv
rtl/lps_itm_qm_counts.sv
rtl/lps_itm_qm_pointers.sv
rtl/lps_itm_qm.sv
rtl/lps_itm_dram_write.sv
rtl/lps_itm_dram_read.sv
rtl/lps_itm_dram.sv
rtl/lps_itm_link.sv
rtl/lps_itm_fetch_cache.sv
rtl/lps_itm_fetch_counts.sv
rtl/lps_itm_fetch.sv
rtl/lps_itm_tx.sv
rtl/lps_itm_csr_core.sv
rtl/lps_itm_csr.sv
rtl/lps_itm_top.sv
rtl/lps_itm_cioq2_top.sv
