# ============================================================================
# syn.mk : synthesis and layout through the OpenROAD flow
# ============================================================================
# Included from the Makefile, which gives BUILD and PARAMS_<build>.

SYN_DIR      := $(BUILD)/syn
SYN_BUILDS   := default layout
PNR_BUILD    := pnr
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

# ============================================================================
# Layout
# ============================================================================
# jl2_top of the layout build (32 KiB, 4 ways) is laid out in the flow's
# hierarchical mode. Every unit is a block with its own config
# (syn/jl2_<unit>/config.mk), hardened at the build's parameters with its
# RAM macros inside and written as an abstract. jl2_top is then placed and
# routed with the blocks as macros, and its timing includes every path
# between blocks. make -jN pnr hardens N blocks at a time.
PNR_UNITS := core_if req_pipe tag_array data_ctrl mshr victim_buf snoop \
             inv_queue fabric_if regs

PARAMS_pnr := $(PARAMS_layout)
PNR_DIR    := $(SYN_DIR)/$(PNR_BUILD)

pnr_flow    = $(call flow_make,$(PNR_BUILD)) $(if $(1),DESIGN_CONFIG=$(abspath syn/jl2_$(1)/config.mk))
pnr_name    = jl2_$(if $(1),$(1),top)
pnr_reports = $(abspath $(PNR_DIR))/reports/asap7/jl2_$(PNR_BUILD)$(if $(1),_jl2_$(1))/base
pnr_args    = $(call pnr_name,$(1))=$(call pnr_reports,$(1)),$(abspath $(PNR_DIR))/$(call pnr_name,$(1)).time

# Each run is timed for its wall-clock time and peak memory
define pnr_run
	@mkdir -p $(PNR_DIR)
	@echo "pnr $(call pnr_name,$(1)): $(PARAMS_pnr)"
	@/usr/bin/time -v -o $(PNR_DIR)/$(call pnr_name,$(1)).time $(call pnr_flow,$(1)) $(2) \
	  > $(PNR_DIR)/$(call pnr_name,$(1)).log 2>&1 \
	  || { tail -30 $(PNR_DIR)/$(call pnr_name,$(1)).log; \
	       echo "pnr $(call pnr_name,$(1)): flow failed, see $(PNR_DIR)/$(call pnr_name,$(1)).log"; exit 1; }
	@rm -f $(call pnr_reports,$(1))/jl2_pnr_timing.rpt
	@$(call pnr_flow,$(1)) RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=jl2_pnr_timing run \
	  > $(PNR_DIR)/$(call pnr_name,$(1)).timing.log 2>&1 \
	  || { tail -30 $(PNR_DIR)/$(call pnr_name,$(1)).timing.log; \
	       echo "pnr $(call pnr_name,$(1)): timing failed, see $(PNR_DIR)/$(call pnr_name,$(1)).timing.log"; exit 1; }
endef

# One unit of the layout build synthesized alone, with the layout's ABC
# script, for its cell count
$(foreach u,$(PNR_UNITS),$(eval PARAMS_unit_$(u) := $(PARAMS_layout)))

.PHONY: $(addprefix synth-unit-,$(PNR_UNITS))

$(addprefix synth-unit-,$(PNR_UNITS)): synth-unit-%: syn-tools
	@mkdir -p $(SYN_DIR)/unit_$*
	@echo "synth-unit $*: $(PARAMS_unit_$*)"
	@$(call flow_make,unit_$*) JL2_UNIT=$* ABC_AREA=1 synth > $(SYN_DIR)/unit_$*/synth.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/unit_$*/synth.log; echo "synth-unit $*: flow failed, see $(SYN_DIR)/unit_$*/synth.log"; exit 1; }
	@python3 syn/report.py synth-stat $*=$(call syn_reports,unit_$*)

.PHONY: pnr pnr-report pnr-top $(addprefix pnr-block-,$(PNR_UNITS))

# Reports every block and the top, also after a failed run
pnr:
	@status=0; $(MAKE) --no-print-directory -k pnr-top || status=1; \
	  python3 syn/report.py pnr $(foreach u,top $(PNR_UNITS),$(call pnr_args,$(filter-out top,$(u)))) \
	  || status=1; exit $$status

pnr-report:
	@python3 syn/report.py pnr $(foreach u,top $(PNR_UNITS),$(call pnr_args,$(filter-out top,$(u))))

# A block runs the flow's own block target, as the top's flow would, and
# then writes its timing models again one corner at a time. The target
# is made together with <block>_typ.lib, which is never written with two
# corners, and the top's flow would harden the block again on every run
# while it is missing. The name is linked to the WC model, which the top
# reads in its place.
$(addprefix pnr-block-,$(PNR_UNITS)): pnr-block-%: syn-tools
	$(call pnr_run,$*,generate_abstract)
	@for corner in WC BC; do \
	  $(call pnr_flow,$*) CORNERS=$$corner RUN_SCRIPT=$(abspath syn/block_model.tcl) \
	    RUN_LOG_NAME_STEM=jl2_model_$$corner run > $(PNR_DIR)/jl2_$*.model_$$corner.log 2>&1 \
	    || { tail -20 $(PNR_DIR)/jl2_$*.model_$$corner.log; echo "pnr jl2_$*: $$corner model failed"; exit 1; }; \
	done
	@ln -sf jl2_$*_WC.lib $(subst /reports/,/results/,$(call pnr_reports,$*))/jl2_$*_typ.lib

# jl2_top is read by the flow as a netlist of its unit instances, written
# from the RTL by syn/top_shell.tcl with the units as black boxes
PNR_SHELL   := $(PNR_DIR)/jl2_top_shell.v
PNR_SOURCES := $(shell grep -v -e '^+' -e '^\#' -e '^$$' $(RTL_F))

$(PNR_SHELL): $(PNR_SOURCES) $(RTL_F) syn/top_shell.tcl | syn-tools
	@mkdir -p $(PNR_DIR)
	@JL2_SHELL_OUT=$(abspath $@) \
	  JL2_SHELL_PARAMS="$(subst =, ,$(PARAMS_pnr))" \
	  JL2_SHELL_UNITS="$(addprefix jl2_,$(PNR_UNITS))" \
	  JL2_SHELL_MACROS="fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46" \
	  JL2_SHELL_LIBS="$(foreach m,128x64 64x64 32x46,$(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_$(m).lib)" \
	  JL2_SHELL_INCLUDE=rtl/include JL2_SHELL_FILES="$(PNR_SOURCES)" \
	  yosys -q -l $(PNR_DIR)/jl2_top_shell.log -c syn/top_shell.tcl > /dev/null \
	  || { tail -20 $(PNR_DIR)/jl2_top_shell.log; echo "pnr jl2_top: netlist of the units failed"; exit 1; }

pnr-top: $(addprefix pnr-block-,$(PNR_UNITS)) $(PNR_SHELL)
	$(call pnr_run,)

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
