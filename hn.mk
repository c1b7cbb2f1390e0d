# ============================================================================
# hn.mk : home node lint, elaboration, unit tests and synthesis
# ============================================================================
# Included from the Makefile.

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

HN_RTL_F     := rtl/hn/jl2_hn_rtl.f
HN_SIM_F     := rtl/hn/jl2_hn_sim.f
HN_MACRO_SIM := $(shell grep '^rtl/ram/sim/' $(HN_SIM_F))
HN_BUILD     ?= $(BUILD)/hn

# ============================================================================
# Home builds
# ============================================================================
# The parameter ends, one point inside every range and the layout build.
# Other make files take the sets from here through hn_params and hn_gparams.
HN_BUILDS         := default small middle large layout
HN_PARAMS_default :=
HN_PARAMS_small   := NCACHES=2 TRACKERS=4 BINV=2 REQ_DEPTH=4 SF_ENTRIES=1024 SF_WAYS=4 \
                     SLICE_BITS=0 PADDR_WIDTH=32
HN_PARAMS_middle  := NCACHES=33 TRACKERS=34 BINV=9 REQ_DEPTH=9 SF_ENTRIES=4096 SF_WAYS=8 \
                     SLICE_BITS=3 PADDR_WIDTH=42
HN_PARAMS_large   := NCACHES=64 TRACKERS=64 BINV=16 REQ_DEPTH=15 SF_ENTRIES=32768 SF_WAYS=16 \
                     SLICE_BITS=6 PADDR_WIDTH=52
HN_PARAMS_layout  := NCACHES=4 SF_ENTRIES=1024 SF_WAYS=4 TRACKERS=8

hn_params  = $(HN_PARAMS_$(1))
hn_gparams = $(foreach p,$(HN_PARAMS_$(1)),-G$(p))

.PHONY: hn-lint hn-elab hn-unit $(addprefix hn-lint-,$(HN_BUILDS)) $(addprefix hn-elab-,$(HN_BUILDS))

# ============================================================================
# Lint
# ============================================================================
hn-lint: $(addprefix hn-lint-,$(HN_BUILDS))

$(addprefix hn-lint-,$(HN_BUILDS)): hn-lint-%:
	@echo "hn-lint $*: verilator"
	@$(VERILATOR) --lint-only -Wall --top-module jl2_hn_top -f $(HN_SIM_F) $(call hn_gparams,$*)
	@echo "hn-lint $*: slang"
	@$(SLANG) --quiet --top jl2_hn_top -f $(HN_SIM_F) $(call hn_gparams,$*)

# ============================================================================
# Elaboration checks
# ============================================================================
# The macros of the simulation list are read as blackboxes. Latches, logic
# loops, undriven and multiply driven nets fail the target.
hn-elab: $(addprefix hn-elab-,$(HN_BUILDS))

$(addprefix hn-elab-,$(HN_BUILDS)): hn-elab-%:
	@mkdir -p $(HN_BUILD)/elab
	@echo "hn-elab $*: yosys"
	@$(YOSYS) -q -l $(HN_BUILD)/elab/$*.log -p " \
	  $(foreach m,$(HN_MACRO_SIM),read_verilog -lib $(m);) \
	  read_slang --top jl2_hn_top -f $(HN_RTL_F) $(call hn_gparams,$*); \
	  hierarchy -top jl2_hn_top; \
	  proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert; \
	  scc -select; select -assert-none %" \
	  || { tail -30 $(HN_BUILD)/elab/$*.log; exit 1; }

# ============================================================================
# Unit tests
# ============================================================================
# Every dv/hn/unit/jl2_hn_<unit>_tb.sv is built once and run on each seed.
# A run passes only when it exits 0 and prints a line that starts with
# "PASS jl2_hn_<unit>_tb".
HN_UNIT_TBS    := $(sort $(basename $(notdir $(wildcard dv/hn/unit/jl2_hn_*_tb.sv))))
HN_UNIT_SEEDS  := 1 2 3
HN_UNIT_DIR    := $(HN_BUILD)/unit
HN_UNIT_JOBS   ?= 2
HN_CHECKERS    := $(wildcard dv/hn/checkers/*.sv)
HN_UNIT_FLAGS  := --binary --assert --timing -O2 --x-assign unique --x-initial unique \
                  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style --build-jobs $(HN_UNIT_JOBS)
HN_UNIT_DEPS   := $(HN_SIM_F) $(HN_CHECKERS) $(wildcard rtl/hn/*.v rtl/hn/ram/*.v rtl/hn/include/*.vh) \
                  $(HN_MACRO_SIM)

$(HN_UNIT_DIR)/%/Vtb: dv/hn/unit/%.sv $(HN_UNIT_DEPS)
	@mkdir -p $(HN_UNIT_DIR)/$*
	@echo "hn-unit build $*"
	@$(VERILATOR) $(HN_UNIT_FLAGS) --top-module $* --Mdir $(HN_UNIT_DIR)/$*/obj -o ../Vtb \
	  -f $(HN_SIM_F) $(HN_CHECKERS) $< > $(HN_UNIT_DIR)/$*/build.log 2>&1 \
	  || { tail -30 $(HN_UNIT_DIR)/$*/build.log; echo "hn-unit build $*: FAIL"; exit 1; }

hn-unit:
	@test -n "$(HN_UNIT_TBS)" || { echo "hn-unit: no testbench dv/hn/unit/jl2_hn_*_tb.sv"; exit 1; }
	@status=0; for tb in $(HN_UNIT_TBS); do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(HN_UNIT_DIR)/$$tb/Vtb \
	    || { echo "hn-unit $$tb: FAIL (build)"; status=1; continue; }; \
	  for seed in $(HN_UNIT_SEEDS); do \
	    log=$(HN_UNIT_DIR)/$$tb/seed$$seed.log; \
	    $(HN_UNIT_DIR)/$$tb/Vtb +SEED=$$seed > $$log 2>&1; rc=$$?; \
	    if [ $$rc -eq 0 ] && grep -qE "^PASS $$tb([ :]|$$)" $$log; then \
	      echo "hn-unit $$tb seed $$seed: PASS"; \
	    else \
	      echo "hn-unit $$tb seed $$seed: FAIL (exit $$rc, see $$log)"; tail -5 $$log; status=1; \
	    fi; \
	  done; \
	done; exit $$status

# ============================================================================
# Synthesis
# ============================================================================
# The home's default and layout builds go through the flow's synthesis and
# are timed at the slow corner by syn/synth_timing.tcl, as for the L2.
HN_SYN_DIR    := $(HN_BUILD)/syn
HN_SYN_BUILDS := default layout
HN_SYN_CONFIG := $(abspath syn/hn/config.mk)
HN_FLOW_CORES ?= 2

hn_flow_make = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
  make --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(HN_SYN_CONFIG) \
  WORK_HOME=$(abspath $(HN_SYN_DIR)/$(1)) \
  JL2_HN_BUILD=$(1) \
  JL2_HN_TOP_PARAMS="$(subst =, ,$(HN_PARAMS_$(1)))" \
  NUM_CORES=$(HN_FLOW_CORES)

hn_syn_reports = $(abspath $(HN_SYN_DIR)/$(1))/reports/asap7/jl2_hn_$(1)/base

.PHONY: hn-synth hn-syn-tools $(addprefix hn-synth-,$(HN_SYN_BUILDS))

hn-syn-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "hn-synth: FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }
	@for tool in yosys openroad python3; do \
	  command -v $$tool > /dev/null || { echo "hn-synth: $$tool not found on PATH"; exit 1; }; \
	done

hn-synth: $(addprefix hn-synth-,$(HN_SYN_BUILDS))
	@python3 syn/hn/report.py $(foreach b,$(HN_SYN_BUILDS),$(b)=$(call hn_syn_reports,$(b)))

$(addprefix hn-synth-,$(HN_SYN_BUILDS)): hn-synth-%: hn-syn-tools
	@mkdir -p $(HN_SYN_DIR)/$*
	@echo "hn-synth $*: $(if $(HN_PARAMS_$*),$(HN_PARAMS_$*),default parameters)"
	@$(call hn_flow_make,$*) synth > $(HN_SYN_DIR)/$*/synth.log 2>&1 \
	  || { tail -30 $(HN_SYN_DIR)/$*/synth.log; echo "hn-synth $*: flow failed, see $(HN_SYN_DIR)/$*/synth.log"; exit 1; }
	@rm -f $(call hn_syn_reports,$*)/jl2_synth_timing.rpt
	@$(call hn_flow_make,$*) RUN_SCRIPT=$(abspath syn/synth_timing.tcl) RUN_LOG_NAME_STEM=jl2_synth_timing run \
	  > $(HN_SYN_DIR)/$*/timing.log 2>&1 \
	  || { tail -30 $(HN_SYN_DIR)/$*/timing.log; echo "hn-synth $*: timing failed, see $(HN_SYN_DIR)/$*/timing.log"; exit 1; }
