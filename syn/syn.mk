# ============================================================================
# syn.mk : synthesis and layout through the OpenROAD flow
# ============================================================================
# Included from the Makefile, which gives BUILD and PARAMS_<build>.

SYN_DIR      := $(BUILD)/syn
SYN_BUILDS   := default layout
SYN_CONFIG   := $(abspath syn/config.mk)
SYN_TOOLS    := yosys openroad python3
FLOW_CORES   ?= 2

# The flow runs as a make of its own. Flags and command-line variables of
# this make are kept out of it, and abc needs a short TMPDIR.
flow_make = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) \
  WORK_HOME=$(abspath $(SYN_DIR)/$(1)) \
  JL2_BUILD=$(1) \
  JL2_TOP_PARAMS="$(subst =, ,$(PARAMS_$(1)))" \
  NUM_CORES=$(FLOW_CORES)

syn_reports = $(abspath $(SYN_DIR)/$(1))/reports/asap7/jl2_$(1)/base

.PHONY: synth pnr syn-tools $(addprefix synth-,$(SYN_BUILDS))

# ============================================================================
# Tool check
# ============================================================================
syn-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "syn: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }
	@for tool in $(SYN_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "syn: $$tool not found on PATH"; exit 1; }; \
	done

# ============================================================================
# Synthesis
# ============================================================================
# Each build is synthesized by the flow, then timed at the slow corner by
# syn/synth_timing.tcl. The flow is rerun only when its inputs changed.
synth: $(addprefix synth-,$(SYN_BUILDS))
	@python3 syn/report.py synth $(foreach b,$(SYN_BUILDS),$(b)=$(call syn_reports,$(b)))

$(addprefix synth-,$(SYN_BUILDS)): synth-%: syn-tools
	@mkdir -p $(SYN_DIR)/$*
	@echo "synth $*: $(if $(PARAMS_$*),$(PARAMS_$*),default parameters)"
	@$(call flow_make,$*) synth > $(SYN_DIR)/$*/synth.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/$*/synth.log; echo "synth $*: flow failed, see $(SYN_DIR)/$*/synth.log"; exit 1; }
	@rm -f $(call syn_reports,$*)/jl2_synth_timing.rpt
	@$(call flow_make,$*) RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=jl2_synth_timing run \
	  > $(SYN_DIR)/$*/timing.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/$*/timing.log; echo "synth $*: timing failed, see $(SYN_DIR)/$*/timing.log"; exit 1; }

# The worst endpoints of each synthesized build, grouped by start and end
# unit. JL2_PATH_COUNT sets how many endpoints are listed. Run make synth first.
JL2_PATH_COUNT ?= 3000

.PHONY: synth-paths $(addprefix synth-paths-,$(SYN_BUILDS))
synth-paths: $(addprefix synth-paths-,$(SYN_BUILDS))

$(addprefix synth-paths-,$(SYN_BUILDS)): synth-paths-%: syn-tools
	@test -f $(SYN_DIR)/$*/results/asap7/jl2_$*/base/1_synth.odb \
	  || { echo "synth-paths $*: no netlist, run make synth"; exit 1; }
	@rm -f $(call syn_reports,$*)/jl2_synth_paths.rpt
	@$(call flow_make,$*) RUN_SCRIPT=$(abspath syn/synth_paths.tcl) RUN_LOG_NAME_STEM=jl2_synth_paths \
	  JL2_PATH_COUNT=$(JL2_PATH_COUNT) run > $(SYN_DIR)/$*/paths.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/$*/paths.log; echo "synth-paths $*: timing failed, see $(SYN_DIR)/$*/paths.log"; exit 1; }
	@echo "synth-paths $*"
	@python3 syn/path_groups.py $(call syn_reports,$*)/jl2_synth_paths.rpt

# The worst paths from and into the register-file tiles of each synthesized
# build, first with the tile derate of the SDC and then with the typical
# view alone. Run make synth first.
.PHONY: tile-paths $(addprefix tile-paths-,$(SYN_BUILDS))
tile-paths: $(addprefix tile-paths-,$(SYN_BUILDS))

$(addprefix tile-paths-,$(SYN_BUILDS)): tile-paths-%: syn-tools
	@test -f $(SYN_DIR)/$*/results/asap7/jl2_$*/base/1_synth.odb \
	  || { echo "tile-paths $*: no netlist, run make synth"; exit 1; }
	@rm -f $(call syn_reports,$*)/jl2_tile_paths.rpt
	@$(call flow_make,$*) RUN_SCRIPT=$(abspath syn/tile_paths.tcl) RUN_LOG_NAME_STEM=jl2_tile_paths run \
	  > $(SYN_DIR)/$*/tile_paths.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/$*/tile_paths.log; echo "tile-paths $*: timing failed, see $(SYN_DIR)/$*/tile_paths.log"; exit 1; }
	@echo "tile-paths $*"
	@cat $(call syn_reports,$*)/jl2_tile_paths.rpt

# ============================================================================
# Layout
# ============================================================================
# jl2_top of the layout build is too large to lay out flat, so every unit it
# instances is laid out as a design of its own, from its config
# (syn/jl2_<unit>/config.mk, which includes syn/config.mk) and the one SDC.
# Paths between units are timed whole by make synth. The order puts the
# longest runs first, so make -jN pnr finishes early.
PNR_UNITS := data_ctrl mshr snoop victim_buf fabric_if inv_queue regs \
             tag_array req_pipe core_if
PNR_DIR   := $(SYN_DIR)/pnr

# Parameters that jl2_top passes each unit. A unit gets those of the layout
# build among them, and its defaults, which are jl2_top's, for the rest.
PNR_PASSED_core_if    := PADDR_WIDTH
PNR_PASSED_req_pipe   := CAPACITY WAYS MSHRS IQ_DEPTH VICTIMS SNOOP_DEPTH PADDR_WIDTH
PNR_PASSED_tag_array  := CAPACITY WAYS PADDR_WIDTH
PNR_PASSED_data_ctrl  := CAPACITY WAYS
PNR_PASSED_mshr       := CAPACITY WAYS MSHRS VICTIMS IQ_DEPTH PADDR_WIDTH
PNR_PASSED_victim_buf := VICTIMS PADDR_WIDTH
PNR_PASSED_snoop      := CAPACITY WAYS IQ_DEPTH VICTIMS SNOOP_DEPTH PADDR_WIDTH
PNR_PASSED_inv_queue  := IQ_DEPTH PADDR_WIDTH
PNR_PASSED_fabric_if  := CAPACITY WAYS VICTIMS MSHRS IQ_DEPTH SNOOP_DEPTH PADDR_WIDTH
PNR_PASSED_regs       := CAPACITY WAYS MSHRS IQ_DEPTH VICTIMS SNOOP_DEPTH PADDR_WIDTH

pnr_params  = $(filter $(addsuffix =%,$(PNR_PASSED_$(1))),$(PARAMS_layout))
pnr_flow    = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/jl2_$(1)/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR)) \
  JL2_BUILD=pnr \
  JL2_TOP_PARAMS="$(subst =, ,$(call pnr_params,$(1)))" \
  NUM_CORES=$(FLOW_CORES)
pnr_reports = $(abspath $(PNR_DIR))/reports/asap7/jl2_$(1)/base
pnr_log     = $(PNR_DIR)/jl2_$(1)
pnr_args    = jl2_$(1)=$(call pnr_reports,$(1)),$(abspath $(call pnr_log,$(1))).time

.PHONY: pnr pnr-report $(addprefix pnr-unit-,$(PNR_UNITS))

# Reports every unit, also after a failed run
pnr:
	@status=0; $(MAKE) --no-print-directory -k $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	  $(MAKE) --no-print-directory pnr-report || status=1; exit $$status

pnr-report:
	@python3 syn/report.py pnr $(foreach u,$(PNR_UNITS),$(call pnr_args,$(u)))

# A unit is synthesized first and its paths from inputs to outputs listed,
# then laid out and timed at both corners. Each flow run appends its wall
# time and peak memory to jl2_<unit>.time, and the flow redoes a step only
# when its inputs changed.
$(addprefix pnr-unit-,$(PNR_UNITS)): pnr-unit-%: syn-tools
	@mkdir -p $(PNR_DIR)
	@rm -f $(call pnr_log,$*).time $(call pnr_reports,$*)/jl2_comb_paths.rpt $(call pnr_reports,$*)/jl2_pnr_timing.rpt
	@echo "pnr jl2_$*: $(or $(call pnr_params,$*),default parameters)"
	@/usr/bin/time -v -a -o $(call pnr_log,$*).time $(call pnr_flow,$*) synth > $(call pnr_log,$*).log 2>&1 \
	  || { tail -30 $(call pnr_log,$*).log; echo "pnr jl2_$*: synthesis failed, see $(call pnr_log,$*).log"; exit 1; }
	@$(call pnr_flow,$*) RUN_SCRIPT=$(abspath syn/comb_paths.tcl) RUN_LOG_NAME_STEM=jl2_comb_paths run \
	  > $(call pnr_log,$*).comb.log 2>&1 \
	  || { tail -30 $(call pnr_log,$*).comb.log; echo "pnr jl2_$*: path list failed, see $(call pnr_log,$*).comb.log"; exit 1; }
	@/usr/bin/time -v -a -o $(call pnr_log,$*).time $(call pnr_flow,$*) finish >> $(call pnr_log,$*).log 2>&1 \
	  || { tail -30 $(call pnr_log,$*).log; echo "pnr jl2_$*: flow failed, see $(call pnr_log,$*).log"; exit 1; }
	@$(call pnr_flow,$*) RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=jl2_pnr_timing run \
	  > $(call pnr_log,$*).timing.log 2>&1 \
	  || { tail -30 $(call pnr_log,$*).timing.log; echo "pnr jl2_$*: timing failed, see $(call pnr_log,$*).timing.log"; exit 1; }

# ============================================================================
# Unit port budgets
# ============================================================================
# The layout build of jl2_top is synthesized with its ten units kept as
# modules, the nets between them are timed at WC by syn/unit_boundaries.tcl,
# and syn/unit_budgets.py writes the budgets of every unit port to
# syn/jl2_unit_budgets.sdc. The units are marked in the flow's canonical RTL
# before synthesis, because their module names hold a $ that the flow's
# SYNTH_KEEP_MODULES does not pass through.
PARAMS_budgets  := $(PARAMS_layout)
BUDGET_DIR      := $(SYN_DIR)/budgets
BUDGET_RESULTS   = $(abspath $(BUDGET_DIR))/results/asap7/jl2_budgets/base
BUDGET_MODULES   = $(foreach u,$(PNR_UNITS),jl2_$(u)?jl2_top.u_$(u))

.PHONY: synth-budgets
synth-budgets: syn-tools
	@mkdir -p $(BUDGET_DIR)
	@echo "synth-budgets: $(PARAMS_budgets), units kept"
	@$(call flow_make,budgets) $(BUDGET_RESULTS)/1_1_yosys_canonicalize.rtlil > $(BUDGET_DIR)/synth.log 2>&1 \
	  || { tail -30 $(BUDGET_DIR)/synth.log; echo "synth-budgets: flow failed, see $(BUDGET_DIR)/synth.log"; exit 1; }
	@grep -q keep_hierarchy $(BUDGET_RESULTS)/1_1_yosys_canonicalize.rtlil \
	  || yosys -q -p "read_rtlil $(BUDGET_RESULTS)/1_1_yosys_canonicalize.rtlil; \
	    setattr -mod -set keep_hierarchy 1 $(BUDGET_MODULES); \
	    write_rtlil $(BUDGET_RESULTS)/1_1_yosys_canonicalize.rtlil" >> $(BUDGET_DIR)/synth.log 2>&1
	@test "$$(grep -c '^attribute .keep_hierarchy' $(BUDGET_RESULTS)/1_1_yosys_canonicalize.rtlil)" = "$(words $(PNR_UNITS))" \
	  || { echo "synth-budgets: not every unit is marked to be kept"; exit 1; }
	@$(call flow_make,budgets) synth >> $(BUDGET_DIR)/synth.log 2>&1 \
	  || { tail -30 $(BUDGET_DIR)/synth.log; echo "synth-budgets: flow failed, see $(BUDGET_DIR)/synth.log"; exit 1; }
	@rm -f $(call syn_reports,budgets)/jl2_unit_boundaries.rpt
	@$(call flow_make,budgets) RUN_SCRIPT=$(abspath syn/unit_boundaries.tcl) RUN_LOG_NAME_STEM=jl2_unit_boundaries run \
	  > $(BUDGET_DIR)/timing.log 2>&1 \
	  || { tail -30 $(BUDGET_DIR)/timing.log; echo "synth-budgets: timing failed, see $(BUDGET_DIR)/timing.log"; exit 1; }
	@python3 syn/unit_budgets.py $(BUDGET_RESULTS)/1_2_yosys.v \
	  $(call syn_reports,budgets)/jl2_unit_boundaries.rpt syn/jl2_unit_budgets.sdc

# One unit of the layout build synthesized alone, with the layout's ABC
# script, for its cell count
$(foreach u,$(PNR_UNITS),$(eval PARAMS_unit_$(u) := $(call pnr_params,$(u))))

.PHONY: $(addprefix synth-unit-,$(PNR_UNITS))

$(addprefix synth-unit-,$(PNR_UNITS)): synth-unit-%: syn-tools
	@mkdir -p $(SYN_DIR)/unit_$*
	@echo "synth-unit $*: $(PARAMS_unit_$*)"
	@$(call flow_make,unit_$*) JL2_UNIT=$* ABC_AREA=1 synth > $(SYN_DIR)/unit_$*/synth.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/unit_$*/synth.log; echo "synth-unit $*: flow failed, see $(SYN_DIR)/unit_$*/synth.log"; exit 1; }
	@python3 syn/report.py synth-stat $*=$(call syn_reports,unit_$*)

# ============================================================================
# Gate-level tests
# ============================================================================
# The synthesized layout netlist runs in Icarus from X. The reset test holds
# the inputs idle and checks that every control output is known after reset.
# The read test fills eight lines over two sets and every way, stores into
# each and reads every beat back. Run make synth first. GLS_NETLIST and
# GLS_DIR point the tests at another netlist, for example a broken copy.
GLS_NETLIST ?= $(SYN_DIR)/layout/results/asap7/jl2_layout/base/1_2_yosys.v
GLS_DIR     ?= $(SYN_DIR)/gls
GLS_TESTS   ?= reset read
GLS_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gls
gls:
	@for tool in iverilog vvp; do \
	  command -v $$tool > /dev/null || { echo "gls: $$tool not found on PATH"; exit 1; }; \
	done
	@test -f $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@status=0; for test in $(GLS_TESTS); do \
	  echo "gls $$test: $(GLS_NETLIST)"; \
	  iverilog -g2005 -o $(GLS_DIR)/$$test.vvp -s jl2_gls_$${test}_tb -I dv/gls \
	    dv/gls/jl2_gls_$${test}_tb.v $(GLS_NETLIST) $(GLS_CELLS) $(MACRO_SIM) \
	    > $(GLS_DIR)/$$test.compile.log 2>&1 \
	    || { tail -20 $(GLS_DIR)/$$test.compile.log; echo "gls $$test: FAIL (compile)"; status=1; continue; }; \
	  vvp -n $(GLS_DIR)/$$test.vvp > $(GLS_DIR)/$$test.log 2>&1; \
	  grep "^gls $$test" $(GLS_DIR)/$$test.log; \
	  grep -qx PASS $(GLS_DIR)/$$test.log || { tail -20 $(GLS_DIR)/$$test.log; echo "gls $$test: FAIL"; status=1; }; \
	done; exit $$status
