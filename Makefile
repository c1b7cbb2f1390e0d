# ============================================================================
# Makefile : lint, simulation tests and elaboration checks
# ============================================================================
SHELL     := /bin/bash
NPROC     := $(shell nproc)
# Compile jobs of a testbench built on its own. Under make -j the builds
# share the jobserver of the calling make instead.
BUILD_JOBS := $(NPROC)
BUILD     := build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

RTL_F     := rtl/jl2_rtl.f
SIM_F     := rtl/jl2_sim.f
MACRO_SIM := $(wildcard rtl/ram/sim/*.v)

# ============================================================================
# Shipped builds
# ============================================================================
BUILDS           := default small large layout formal
PARAMS_default   :=
PARAMS_small     := CAPACITY=65536 WAYS=4 MSHRS=4 IQ_DEPTH=0 VICTIMS=2 SNOOP_DEPTH=2 PADDR_WIDTH=32
PARAMS_large     := CAPACITY=1048576 WAYS=16 MSHRS=32 PADDR_WIDTH=52
PARAMS_layout    := CAPACITY=32768 WAYS=4
PARAMS_formal    := CAPACITY=256 WAYS=2 MSHRS=2

gparams = $(foreach p,$(PARAMS_$(1)),-G$(p))

# The home node is a block of its own with its own targets (hn-lint,
# hn-elab, hn-unit, hn-tb, hn-model, hn-synth). The CI targets below run
# them beside the L2's.
include hn.mk
include dv/hn/tb.mk

.PHONY: all lint test tb-build elab mutants clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# ============================================================================
# Lint
# ============================================================================
# The macro models are read as well, so every instance resolves. Waivers sit
# in the sources, each with its reason on the same line.
lint: $(addprefix lint-,$(BUILDS)) hn-lint

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $*: verilator"
	@$(VERILATOR) --lint-only -Wall --top-module jl2_top -f $(SIM_F) $(call gparams,$*)
	@echo "lint $*: slang"
	@$(SLANG) --quiet --top jl2_top -f $(SIM_F) $(call gparams,$*)

# ============================================================================
# Simulation tests
# ============================================================================
TB_CONFIGS := $(shell sed -e 's/\#.*//' dv/tb/configs.list | awk 'NF {print $$1}')
TB_SRCS    := dv/ref/jl2_ref_pkg.sv dv/tb/jl2_tb_pkg.sv dv/ref/jl2_sb.sv \
              dv/tb/jl2_noc_link.sv dv/tb/jl2_noc.sv dv/tb/jl2_home.sv \
              dv/tb/jl2_core_drv.sv dv/tests/jl2_tests.sv dv/tb/jl2_tb_top.sv
TB_DEPS    := $(TB_SRCS) dv/tb/jl2_tb_obj.mk $(wildcard dv/tests/*.svh dv/checkers/*.sv dv/ref/*.c rtl/*.v rtl/ram/*.v \
              rtl/ram/sim/*.v rtl/include/*.vh) $(SIM_F) dv/tb/configs.list
TB_DEFINES ?= $(if $(wildcard dv/tests/tests_system.svh),,+define+JL2_NO_SYSTEM_TESTS)

# Warnings of the testbench build are printed, lint covers the design. The
# C++ of the model is compiled at -O1 and the run-once code at -O0, which
# halves the build time of every configuration.
OPT_MAKEFLAGS ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VFLAGS_CC := --timing -O2 -fno-dfg --assert --x-assign unique --x-initial unique \
             --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
             +incdir+rtl/include +incdir+dv/tests $(TB_DEFINES)
VFLAGS    := --binary $(VFLAGS_CC) --build-jobs $(BUILD_JOBS) -MAKEFLAGS "$(OPT_MAKEFLAGS)"

# Compiler cache
# Verilator writes one C++ file per split of the model and no grouped files,
# so a mutant copy that changes one line recompiles only the few files that
# hold that line and takes the rest from the cache. Paths below the tree are
# hashed relative to it, so copies of the tree in other folders hit as well.
# The DFG optimizer is off (-fno-dfg) because it numbers its temporaries
# across the whole model, so 15 of 38 mutants tried changed the class
# header that every file includes. It costs a tenth of the simulation speed.
CCACHE ?= $(shell command -v ccache)
export CCACHE_DIR       ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR   ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE   ?= 4G

tb_params = $(shell awk '$$1 == "$(1)" {for (i = 2; i <= NF; i++) printf "-G%s ", $$i}' dv/tb/configs.list)

TB_BINS := $(foreach c,$(TB_CONFIGS),$(BUILD)/tb/$(c)/Vjl2_tb_top)

# The system build runs the caches over the RTL home node in place of the
# home model, with the home's own sources and checkers added
f_files   = $(shell grep -v -e '^+' -e '^\#' -e '^$$' $(1) 2>/dev/null)
HN_SYS_SRCS  = $(filter-out $(call f_files,$(SIM_F)),$(call f_files,$(HN_SIM_F))) \
               dv/hn/sys/jl2_hn_sys_home.sv $(wildcard dv/hn/checkers/*.sv)
TB_EXTRA_hnsys = +define+JL2_HN_SYSTEM +incdir+rtl/hn/include $(HN_SYS_SRCS)

$(BUILD)/tb/hnsys/Vjl2_tb_top: $(HN_SIM_F) $(HN_SYS_SRCS) $(wildcard rtl/hn/include/*.vh)

# Verilator writes the C++, then the model is compiled by a sub-make that
# shares the jobserver of make -j, so every build gets the processors that
# the others leave idle. Each step prints its wall and processor time.
tb_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(BUILD_JOBS))

$(BUILD)/tb/%/Vjl2_tb_top: $(TB_DEPS)
	@mkdir -p $(BUILD)/tb/$*
	@echo "build testbench $*"
	@TIMEFORMAT='build testbench $*: Verilator %0R s, %0U s processor'; \
	  time $(VERILATOR) --cc --exe --main --output-groups 0 $(VFLAGS_CC) \
	  --top-module jl2_tb_top $(call tb_params,$*) \
	  --Mdir $(BUILD)/tb/$*/obj -o ../Vjl2_tb_top \
	  -f $(SIM_F) $(TB_SRCS) $(wildcard dv/checkers/*.sv) $(wildcard dv/ref/*.c) $(TB_EXTRA_$*) \
	  > $(BUILD)/tb/$*/build.log 2>&1 || { tail -40 $(BUILD)/tb/$*/build.log; exit 1; }
	@TIMEFORMAT='build testbench $*: C++ %0R s, %0U s processor'; \
	  time $(MAKE) --no-print-directory $(tb_jobs) -C $(BUILD)/tb/$*/obj -f Vjl2_tb_top.mk -f $(CURDIR)/dv/tb/jl2_tb_obj.mk \
	  $(OPT_MAKEFLAGS) OBJCACHE=$(CCACHE) \
	  >> $(BUILD)/tb/$*/build.log 2>&1 || { tail -40 $(BUILD)/tb/$*/build.log; exit 1; }

tb-build: $(TB_BINS)

# Every testbench of both blocks is built first, side by side. The L2
# runs, the home's unit tests and the home's testbench runs follow, and
# the last line adds up their counts.
HN_UNIT_BINS = $(foreach t,$(HN_UNIT_TBS),$(HN_UNIT_DIR)/$(t)/Vtb)

test:
	@$(MAKE) --no-print-directory -j$(NPROC) tb-build hn-tb-build $(HN_UNIT_BINS)
	@mkdir -p $(BUILD)
	@status=0; \
	  dv/tb/run_tests.sh $(BUILD) > $(BUILD)/test-l2.log 2>&1 || status=1; \
	  cat $(BUILD)/test-l2.log; \
	  $(MAKE) --no-print-directory hn-unit > $(BUILD)/test-hn-unit.log 2>&1 || status=1; \
	  cat $(BUILD)/test-hn-unit.log; \
	  TEST_JOBS=$(NPROC) dv/hn/tb/run_tests.sh $(HN_TB_OUT) $(HN_TB_LISTS) > $(BUILD)/test-hn.log 2>&1 \
	    || status=1; \
	  cat $(BUILD)/test-hn.log; \
	  unit_pass=$$(grep -c '^hn-unit .*: PASS$$' $(BUILD)/test-hn-unit.log); \
	  unit_fail=$$(grep -c '^hn-unit .*: FAIL' $(BUILD)/test-hn-unit.log); \
	  echo "home node unit tests: $$unit_pass passed, $$unit_fail failed"; \
	  awk -v up=$$unit_pass -v uf=$$unit_fail \
	    '/^[0-9]+ passed, [0-9]+ failed$$/ {p += $$1; f += $$3} END {print p + up " passed, " f + uf " failed"}' \
	    $(BUILD)/test-l2.log $(BUILD)/test-hn.log; \
	  exit $$status

# ============================================================================
# Elaboration checks
# ============================================================================
# Yosys reads the synthesis file list, the PDK macros stay blackboxes. Latches,
# logic loops, undriven and multiply driven nets fail the target.
ELAB_BUILDS := default formal

elab: $(addprefix elab-,$(ELAB_BUILDS)) hn-elab

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab $*: yosys"
	@$(YOSYS) -q -l $(BUILD)/elab/$*.log -p " \
	  $(foreach m,$(MACRO_SIM),read_verilog -lib $(m);) \
	  read_slang --top jl2_top -f $(RTL_F) $(call gparams,$*); \
	  hierarchy -top jl2_top; \
	  proc; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	  check -assert; \
	  scc -select; select -assert-none %" \
	  || { tail -30 $(BUILD)/elab/$*.log; exit 1; }

# ============================================================================
# Mutants
# ============================================================================
# Deliberate test bugs from dv/mutants/mutants.tsv, all in one copy of the
# RTL that selects a row at run time
mutants:
	@MUTANT_LINT_BUILDS="$(BUILDS)" dv/mutants/run.sh

clean:
	rm -rf $(BUILD)

-include model/model.mk
include dv/regress.mk
include dv/formal/formal.mk
include syn/syn.mk
include dv/coverage.mk
include dv/formal/eqy/eqy.mk
include dv/formal/miter/miter.mk
