# ============================================================================
# formal.mk : SymbiYosys proofs on the two-cache harness
# ============================================================================
FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(BUILD)/formal
SBY           ?= sby
# Jobs run one after another, and an induction job uses two solver processes.
FORMAL_TASKS  := reach home_bmc own_ind own_pdr dirty_ind dirty_pdr \
                 queued_ind queued_pdr retire_ind retire_pdr

.PHONY: formal $(addprefix formal-,$(FORMAL_TASKS))

formal:
	@mkdir -p $(FORMAL_BUILD)
	@for task in $(FORMAL_TASKS); do \
	  echo "formal $$task"; \
	  (cd $(FORMAL_DIR) && $(SBY) -f -d ../../$(FORMAL_BUILD)/$$task jl2_fv.sby $$task) \
	    > $(FORMAL_BUILD)/$$task.log 2>&1; \
	done; \
	$(FORMAL_DIR)/results.sh $(FORMAL_BUILD)

$(addprefix formal-,$(FORMAL_TASKS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@(cd $(FORMAL_DIR) && $(SBY) -f -d ../../$(FORMAL_BUILD)/$* jl2_fv.sby $*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; tail -n 3 $(FORMAL_BUILD)/$*.log
