# ============================================================================
# miter.mk : reset-convergence proofs of mutant rows
# ============================================================================
.PHONY: miter

# Outside CI; each proof runs on one process
miter:
	@dv/formal/miter/run.sh
