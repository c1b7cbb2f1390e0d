# ============================================================================
# coverage.mk : RTL line, branch and functional coverage
# ============================================================================

COV_BUILD   ?= $(BUILD)/cov
COV_JOBS    ?= 3
COV_TARGET  ?= 90
COV_CONFIGS ?=
COV_SRCS    := $(wildcard dv/coverage/*.sv)
COV_BINS    := $(foreach c,$(or $(COV_CONFIGS),$(TB_CONFIGS)),$(COV_BUILD)/tb/$(c)/Vjl2_tb_top)

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
# The test builds with line, branch and covergroup points added. Each build
# compiles on one job, so COV_JOBS bounds the processes in use.
$(COV_BUILD)/tb/%/Vjl2_tb_top: $(TB_DEPS) $(COV_SRCS)
	@mkdir -p $(COV_BUILD)/tb/$*
	@echo "build coverage testbench $*"
	@$(VERILATOR) $(VFLAGS) --build-jobs 1 --coverage-line --coverage-user \
	  --top-module jl2_tb_top $(call tb_params,$*) \
	  --Mdir $(COV_BUILD)/tb/$*/obj -o ../Vjl2_tb_top \
	  -f $(SIM_F) $(TB_SRCS) $(wildcard dv/checkers/*.sv) $(COV_SRCS) $(wildcard dv/ref/*.c) $(TB_EXTRA_$*) \
	  > $(COV_BUILD)/tb/$*/build.log 2>&1 || { tail -40 $(COV_BUILD)/tb/$*/build.log; exit 1; }

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: coverage cov-build

cov-build: $(COV_BINS)

# Runs the lists of make test on the coverage builds, merges the data and
# fails below COV_TARGET percent of RTL lines or branches. COV_CONFIGS
# limits the runs to the named builds.
coverage:
	@$(MAKE) --no-print-directory -j$(COV_JOBS) cov-build
	@COV_TARGET=$(COV_TARGET) COV_CONFIGS="$(COV_CONFIGS)" \
	  dv/coverage/run_coverage.sh $(COV_BUILD) $(COV_JOBS)
