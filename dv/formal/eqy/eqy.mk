# ============================================================================
# eqy.mk : equivalence proofs of surviving mutants
# ============================================================================
.PHONY: eqy

# Outside CI; each proof runs on one process
eqy:
	@dv/formal/eqy/run.sh
