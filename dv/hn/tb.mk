# ============================================================================
# tb.mk : home node testbench builds and test runs
# ============================================================================
HN_TB_MK  := $(lastword $(MAKEFILE_LIST))
BUILD     ?= build
VERILATOR ?= verilator

HN_TB_DIR     := $(BUILD)/hn/tb
HN_TB_CONFIGS := dv/hn/tests/configs.list
HN_TB_LISTS   ?= $(filter-out $(HN_TB_CONFIGS),$(wildcard dv/hn/tests/*.list))
HN_TB_JOBS    ?= 2

HN_TB_SRCS := dv/hn/tb/jl2_hn_tb_pkg.sv \
              dv/hn/ref/jl2_hn_ref_pkg.sv \
              dv/hn/tb/jl2_hn_env_pkg.sv \
              dv/hn/tests/jl2_hn_tests_pkg.sv \
              dv/hn/tb/jl2_hn_tb_top.sv
HN_TB_DEPS := $(HN_TB_SRCS) $(HN_TB_CONFIGS)

HN_TB_DUT  := -f rtl/hn/jl2_hn_sim.f $(wildcard dv/hn/checkers/*.sv)
HN_TB_OUT  := $(HN_TB_DIR)
HN_TB_DEPS += rtl/hn/jl2_hn_sim.f $(wildcard rtl/hn/*.v rtl/hn/ram/*.v dv/hn/checkers/*.sv)

HN_TB_NAMES := $(shell awk '!/^\#/ && NF {print $$1}' $(HN_TB_CONFIGS))
HN_TB_BINS  := $(foreach c,$(HN_TB_NAMES),$(HN_TB_OUT)/$(c)/Vjl2_hn_tb_top)

hn_tb_params = $(shell awk '$$1 == "$(1)" {for (i = 2; i <= NF; i++) printf " -G%s", $$i}' $(HN_TB_CONFIGS))

# One build per configuration line, two builds at a time with one job each
$(HN_TB_OUT)/%/Vjl2_hn_tb_top: $(HN_TB_DEPS)
	@mkdir -p $(HN_TB_OUT)/$*
	@echo "build home testbench $*"
	@$(VERILATOR) --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	  --x-assign unique --x-initial unique --build-jobs 1 \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	  --top-module jl2_hn_tb_top $(call hn_tb_params,$*) \
	  -Irtl/hn/include \
	  $(HN_TB_DUT) $(HN_TB_SRCS) \
	  --Mdir $(HN_TB_OUT)/$*/obj -o ../Vjl2_hn_tb_top \
	  > $(HN_TB_OUT)/$*/build.log 2>&1 || { tail -40 $(HN_TB_OUT)/$*/build.log; exit 1; }

hn-tb-build: $(HN_TB_BINS)

hn-tb:
	@$(MAKE) --no-print-directory -f $(HN_TB_MK) BUILD=$(BUILD) -j$(HN_TB_JOBS) hn-tb-build
	@TEST_JOBS=$(HN_TB_JOBS) dv/hn/tb/run_tests.sh $(HN_TB_OUT) $(HN_TB_LISTS)

.PHONY: hn-tb hn-tb-build
