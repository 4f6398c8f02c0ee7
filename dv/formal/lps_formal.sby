# =============================================================================
# lps_formal.sby : proofs of matching, count safety and service bound
# =============================================================================

# Every task except the cover tasks is an unbounded proof by k-induction on
# the 4-port, 2-class configuration. The depth is the longest induction tried.
# A failed, undecided or timed-out task fails make formal.
[tasks]
one_to_one
count_safety
one_to_one_two_engines
count_safety_two_engines
diagonal
service_bound
service_cover cover
diagonal_two_engines
service_bound_two_engines
service_cover_two_engines cover

[options]
~cover: mode prove
cover: mode cover
timeout 600
cover: depth 40
one_to_one: depth 12
count_safety: depth 12
one_to_one_two_engines: depth 12
count_safety_two_engines: depth 12
diagonal: depth 12
service_bound: depth 20
diagonal_two_engines: depth 12
service_bound_two_engines: depth 20

[engines]
smtbmc yices

[script]
one_to_one: read_slang -DFORMAL -DSYNTHESIS -G MASK_MODE=0 lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
count_safety: read_slang -DFORMAL -DSYNTHESIS -G MASK_MODE=0 lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
one_to_one_two_engines: read_slang -DFORMAL -DSYNTHESIS -G MASK_MODE=0 -G ENGINES=2 lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
count_safety_two_engines: read_slang -DFORMAL -DSYNTHESIS -G MASK_MODE=0 -G ENGINES=2 lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
diagonal: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
service_bound: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
service_cover: read_slang -DFORMAL -DSYNTHESIS lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
diagonal_two_engines: read_slang -DFORMAL -DSYNTHESIS -G MASK_MODE=2 -G ENGINES=2 lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
service_bound_two_engines: read_slang -DFORMAL -DSYNTHESIS -G MASK_MODE=2 -G ENGINES=2 lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
service_cover_two_engines: read_slang -DFORMAL -DSYNTHESIS -G MASK_MODE=2 -G ENGINES=2 lps_pkg.sv lps_rr_arb.sv lps_req.sv lps_match.sv lps_formal_harness.sv --top lps_formal_harness
prep -top lps_formal_harness
one_to_one: chformal -assert -remove lps_formal_harness/a_count_safety lps_formal_harness/a_diagonal_grant lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
count_safety: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_diagonal_grant lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
one_to_one_two_engines: chformal -assert -remove lps_formal_harness/a_count_safety lps_formal_harness/a_diagonal_grant lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
count_safety_two_engines: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_diagonal_grant lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
diagonal: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_count_safety lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
# The diagonal grant is proved by its own task and taken as given here.
service_bound: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_count_safety
service_bound: chformal -assert -assert2assume lps_formal_harness/a_diagonal_grant
service_cover: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_count_safety lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
service_cover: chformal -assert -assert2assume lps_formal_harness/a_diagonal_grant
diagonal_two_engines: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_count_safety lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
service_bound_two_engines: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_count_safety
service_bound_two_engines: chformal -assert -assert2assume lps_formal_harness/a_diagonal_grant
service_cover_two_engines: chformal -assert -remove lps_formal_harness/a_commit_form lps_formal_harness/a_one_to_one lps_formal_harness/a_count_safety lps_formal_harness/a_service_bound lps_formal_harness/a_wait_since_diagonal
service_cover_two_engines: chformal -assert -assert2assume lps_formal_harness/a_diagonal_grant

[files]
../../rtl/lps_pkg.sv
../../rtl/lps_rr_arb.sv
../../rtl/lps_req.sv
../../rtl/lps_match.sv
lps_formal_harness.sv
