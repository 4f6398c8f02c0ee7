# =============================================================================
# mutants.mk : mutant equivalence proofs in the 8-port configurations
# =============================================================================

EQY_ROWS := $(shell awk -F'\t' '$$9 == "eqy" { print $$1 }' dv/mutants/mutants.tsv)

.PHONY: eqy-mutants
eqy-mutants:
	@test -n "$(EQY_ROWS)" || { echo "eqy-mutants: no eqy rows in the table"; exit 1; }
	python3 dv/mutants/run.py --work $(abspath $(BUILD))/mutants-wide --jobs $(JOBS) \
	  --minutes 60 --wide $(EQY_ROWS)
