# ============================================================================
# regress.mk : long seeds outside CI
# ============================================================================
.PHONY: regress

# Runs the lists dv/tests/*_long.list on the testbench builds of make test
regress:
	@$(MAKE) --no-print-directory -j$(NPROC) tb-build
	@REGRESS=1 dv/tb/run_tests.sh $(BUILD)
