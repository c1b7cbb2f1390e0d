# ============================================================================
# miter.mk : reset-convergence proofs of mutant rows
# ============================================================================
.PHONY: miter miter-plru

# Outside CI; each proof runs on one process
miter:
	@dv/formal/miter/run.sh

# Same victims of the PLRU array against row 26, at 4 to 16 sets
miter-plru:
	@dv/formal/miter/plru.sh
