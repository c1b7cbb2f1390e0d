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

# Flow variables set to an empty string on the command line count as set,
# so the surrounding make must not pass its own flags down.
flow_make = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) \
  WORK_HOME=$(abspath $(SYN_DIR)/$(1)) \
  JL2_BUILD=$(1) \
  JL2_TOP_PARAMS="$(subst =, ,$(PARAMS_$(1)))" \
  NUM_CORES=$(FLOW_CORES)

syn_reports = $(abspath $(SYN_DIR)/$(1))/reports/asap7/jl2_$(1)/base
syn_logs    = $(abspath $(SYN_DIR)/$(1))/logs/asap7/jl2_$(1)/base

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

# ============================================================================
# Layout
# ============================================================================
# The 32 KiB, 4-way layout build synthesizes to about 229,000 cells, far past
# what the flow places and routes in reasonable time and memory. make pnr lays
# out the same capacity and ways with the queues at their smallest tested
# sizes. ABC maps it with the area script, which takes a fraction of the time
# of the speed script, and the flow repairs timing after placement.
PARAMS_pnr := $(PARAMS_layout) MSHRS=4 IQ_DEPTH=0 VICTIMS=2 SNOOP_DEPTH=2 PADDR_WIDTH=32

pnr: syn-tools
	@mkdir -p $(SYN_DIR)/$(PNR_BUILD)
	@echo "pnr $(PNR_BUILD): $(PARAMS_$(PNR_BUILD))"
	@$(call flow_make,$(PNR_BUILD)) ABC_AREA=1 > $(SYN_DIR)/$(PNR_BUILD)/pnr.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/$(PNR_BUILD)/pnr.log; echo "pnr: flow failed, see $(SYN_DIR)/$(PNR_BUILD)/pnr.log"; exit 1; }
	@rm -f $(call syn_reports,$(PNR_BUILD))/jl2_pnr_timing.rpt
	@$(call flow_make,$(PNR_BUILD)) RUN_SCRIPT=$(abspath syn/pnr_timing.tcl) RUN_LOG_NAME_STEM=jl2_pnr_timing run \
	  > $(SYN_DIR)/$(PNR_BUILD)/pnr_timing.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/$(PNR_BUILD)/pnr_timing.log; echo "pnr: timing failed, see $(SYN_DIR)/$(PNR_BUILD)/pnr_timing.log"; exit 1; }
	@python3 syn/report.py pnr $(PNR_BUILD)=$(call syn_reports,$(PNR_BUILD))
