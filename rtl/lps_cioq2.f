rtl/lps_pkg.sv
rtl/lps_sync.sv
rtl/lps_reset.sv
rtl/lps_slot_timer.sv
rtl/lps_ram_1r1w.sv
rtl/lps_ram_1rw.sv
rtl/lps_link_rx.sv
rtl/lps_voq_pkg.sv
rtl/lps_voq_queue.sv
rtl/lps_voq_prefetch.sv
rtl/lps_voq_bank.sv
rtl/lps_voq_image.sv
rtl/lps_req.sv
rtl/lps_rr_arb.sv
rtl/lps_match.sv
rtl/lps_credit.sv
rtl/lps_align_grant.sv
rtl/lps_align_xbar.sv
rtl/lps_align.sv
rtl/lps_grant_tx.sv
rtl/lps_csr_core.sv
rtl/lps_csr.sv
rtl/lps_top.sv
rtl/lps_cioq2_top.sv
