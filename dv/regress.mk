# ============================================================================
# regress.mk : long random seeds outside CI
# ============================================================================
REGRESS_LIST    ?= $(wildcard dv/tests/*_long.list)
REGRESS_JOBS    ?= 3
REGRESS_TIMEOUT ?= 3600
REGRESS_CONFIGS := $(shell sed -e 's/\#.*//' $(REGRESS_LIST) | awk 'NF {print $$1}' | sort -u)

.PHONY: regress

regress:
	@$(MAKE) --no-print-directory -j$(REGRESS_JOBS) \
	  $(foreach c,$(REGRESS_CONFIGS),$(BUILD)/tb/$(c)/Vjl2_tb_top)
	@TEST_OUT=$(BUILD)/regress TEST_JOBS=$(REGRESS_JOBS) TEST_TIMEOUT=$(REGRESS_TIMEOUT) \
	  dv/tb/run_tests.sh $(BUILD) $(REGRESS_LIST)
