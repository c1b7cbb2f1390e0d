# ============================================================================
# formal.mk : SymbiYosys proofs on the two-cache harness
# ============================================================================
FORMAL_DIR    := dv/formal
FORMAL_BUILD  := $(BUILD)/formal
SBY           ?= sby
FORMAL_PROPS  := own dirty queued retire
FORMAL_CHECKS := base_bmc open_bmc all_bmc reach home_bmc
FORMAL_TASKS  := $(foreach p,$(FORMAL_PROPS),$(p)_ind $(p)_pdr) $(FORMAL_CHECKS) \
                 own_step dirty_step retire_step queued_step

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_TASKS)) $(addprefix formal-race-,$(FORMAL_PROPS))

# The harness is read once, with every check, and each job keeps its own.
FORMAL_SRCS := dv/checkers/jl2_retire_chk.sv $(FORMAL_DIR)/jl2_fv_home.sv \
               $(FORMAL_DIR)/jl2_fv_core.sv $(FORMAL_DIR)/jl2_fv_top.sv
FORMAL_DEFS := -D FV_OWN -D FV_DIRTY -D FV_QUEUED -D FV_RETIRE -D FV_HOME -D FV_INV -D FV_COVER -D FORMAL

$(FORMAL_BUILD)/jl2_fv.il: $(FORMAL_SRCS) $(wildcard rtl/*.v rtl/ram/*.v rtl/ram/sim/*.v rtl/include/*.vh)
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: read the harness"
	@$(YOSYS) -q -l $(FORMAL_BUILD)/read.log -p " \
	  read_slang $(FORMAL_DEFS) --top jl2_fv_top -f $(SIM_F) $(FORMAL_SRCS); \
	  prep -top jl2_fv_top; flatten; memory_map; opt -fast; \
	  write_rtlil $@" || { tail -30 $(FORMAL_BUILD)/read.log; exit 1; }

# Each property runs its induction (two solver processes) beside its pdr job
# (one), so three solvers run at a time. The first of the two to end with a
# pass or a failure decides and the other is stopped.
formal: $(FORMAL_BUILD)/jl2_fv.il
	@for prop in $(FORMAL_PROPS); do \
	  echo "formal $$prop: induction and pdr"; \
	  $(FORMAL_DIR)/race.sh $(FORMAL_BUILD) $$prop; \
	done; \
	for task in $(FORMAL_CHECKS); do \
	  echo "formal $$task"; \
	  (cd $(FORMAL_DIR) && $(SBY) -f -d ../../$(FORMAL_BUILD)/$$task jl2_fv.sby $$task) \
	    > $(FORMAL_BUILD)/$$task.log 2>&1; \
	done; \
	$(FORMAL_DIR)/results.sh $(FORMAL_BUILD)

$(addprefix formal-race-,$(FORMAL_PROPS)): formal-race-%: $(FORMAL_BUILD)/jl2_fv.il
	@$(FORMAL_DIR)/race.sh $(FORMAL_BUILD) $*; $(FORMAL_DIR)/results.sh $(FORMAL_BUILD) | grep -v "^formal:"

$(addprefix formal-,$(FORMAL_TASKS)): formal-%: $(FORMAL_BUILD)/jl2_fv.il
	@(cd $(FORMAL_DIR) && $(SBY) -f -d ../../$(FORMAL_BUILD)/$* jl2_fv.sby $*) \
	  > $(FORMAL_BUILD)/$*.log 2>&1; tail -n 3 $(FORMAL_BUILD)/$*.log

# ----------------------------------------------------------------------------
# Random run of the harness in Verilator, ten seeds
# ----------------------------------------------------------------------------
FORMAL_SIM_SRCS := dv/checkers/jl2_retire_chk.sv $(FORMAL_DIR)/jl2_fv_home.sv \
                   $(FORMAL_DIR)/jl2_fv_core.sv $(FORMAL_DIR)/jl2_fv_top.sv $(FORMAL_DIR)/jl2_fv_sim.sv
FORMAL_SIM_SEEDS := 1 2 3 4 5 6 7 8 9 10

$(FORMAL_BUILD)/sim/Vjl2_fv_sim: $(FORMAL_SIM_SRCS) $(wildcard rtl/*.v rtl/ram/*.v rtl/ram/sim/*.v rtl/include/*.vh)
	@mkdir -p $(FORMAL_BUILD)/sim
	@$(VERILATOR) --binary --timing --assert -O1 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique +incdir+rtl/include --top-module jl2_fv_sim \
	  --Mdir $(FORMAL_BUILD)/sim/obj -o ../Vjl2_fv_sim -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  -f $(SIM_F) $(FORMAL_SIM_SRCS) > $(FORMAL_BUILD)/sim/build.log 2>&1 \
	  || { tail -40 $(FORMAL_BUILD)/sim/build.log; exit 1; }

formal-sim: $(FORMAL_BUILD)/sim/Vjl2_fv_sim
	@fail=0; for seed in $(FORMAL_SIM_SEEDS); do \
	  $(FORMAL_BUILD)/sim/Vjl2_fv_sim +verilator+seed+$$seed > $(FORMAL_BUILD)/sim/seed$$seed.log 2>&1; \
	  rc=$$?; line=$$(grep "^requests" $(FORMAL_BUILD)/sim/seed$$seed.log); \
	  if [ $$rc -eq 0 ] && grep -q "^PASS jl2_fv_sim" $(FORMAL_BUILD)/sim/seed$$seed.log; then \
	    echo "PASS seed $$seed: $$line"; else echo "FAIL seed $$seed: $$line"; fail=1; fi; \
	done; exit $$fail

# ----------------------------------------------------------------------------
# MSHR flags of the book on jl2_top alone, every input free
# ----------------------------------------------------------------------------
BOOK_TASKS := book_ind book_pdr
BOOK_SRCS  := dv/checkers/jl2_req_book_chk.sv

.PHONY: formal-book

$(FORMAL_BUILD)/book/jl2_book.il: $(BOOK_SRCS) $(wildcard rtl/*.v rtl/ram/*.v rtl/ram/sim/*.v rtl/include/*.vh)
	@mkdir -p $(FORMAL_BUILD)/book
	@$(YOSYS) -q -l $(FORMAL_BUILD)/book/read.log -p " \
	  read_slang -D FORMAL -D FV_BOOK --top jl2_top -f $(SIM_F) $(BOOK_SRCS) $(call gparams,formal); \
	  prep -top jl2_top; flatten; memory_map; opt -fast; \
	  write_rtlil $@" || { tail -30 $(FORMAL_BUILD)/book/read.log; exit 1; }

formal-book: $(FORMAL_BUILD)/book/jl2_book.il
	@fail=0; for task in $(BOOK_TASKS); do \
	  (cd $(FORMAL_DIR)/book && $(SBY) -f -d ../../../$(FORMAL_BUILD)/book/$$task jl2_book.sby $$task) \
	    > $(FORMAL_BUILD)/book/$$task.log 2>&1; \
	  echo "$$task: $$(grep -h "DONE" $(FORMAL_BUILD)/book/$$task.log | tail -1)"; \
	  grep -q "DONE (PASS" $(FORMAL_BUILD)/book/$$task.log || fail=1; \
	done; exit $$fail
