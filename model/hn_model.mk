# ============================================================================
# hn_model.mk : rumur runs of the home node models
# ============================================================================
SHELL := /bin/bash

HN_MODEL_DIR     ?= model
HN_MODEL_BUILD   ?= build/hn_model
HN_MODEL_THREADS ?= 3
HN_MODEL_TIMEOUT ?= 300
HN_MODEL_CC      ?= cc -O2 -mcx16 -pthread
RUMUR            ?= rumur

HN_MODEL_TARGETS := hn-model

# ----------------------------------------------------------------------------
# Runs: model file, constants changed from the file, deadlock mode, and the
# covers that the run cannot reach (an extended regular expression)
# ----------------------------------------------------------------------------
# Covers of memory read errors, unreachable with MEM_ERRORS 0
hn_model_error_covers := grant in state I after a read error|read error after the owner answered I

HN_MODEL_RUNS := hn_protocol_pair hn_protocol_wide hn_protocol_three hn_protocol_tracker \
                 hn_pipeline

hn_protocol_pair_SRC       := jl2_hn_protocol
hn_protocol_pair_SET       := CACHE_COUNT=2 OPEN_LIMIT=2
hn_protocol_pair_DEADLOCK  := stuck
hn_protocol_pair_UNHIT     :=

hn_protocol_wide_SRC       := jl2_hn_protocol
hn_protocol_wide_SET       := CACHE_COUNT=2 OPEN_LIMIT=3 SPLIT_ACKS=0 MEM_ERRORS=0
hn_protocol_wide_DEADLOCK  := stuck
hn_protocol_wide_UNHIT     := $(hn_model_error_covers)

hn_protocol_three_SRC      := jl2_hn_protocol
hn_protocol_three_SET      := CACHE_COUNT=3 OPEN_LIMIT=1 MEM_ERRORS=0
hn_protocol_three_DEADLOCK := stuck
hn_protocol_three_UNHIT    := CLEAN data in O|$(hn_model_error_covers)

hn_protocol_tracker_SRC      := jl2_hn_protocol
hn_protocol_tracker_SET      := CACHE_COUNT=2 OPEN_LIMIT=2 TRACKERS=1
hn_protocol_tracker_DEADLOCK := stuck
hn_protocol_tracker_UNHIT    :=

hn_pipeline_SRC            := jl2_hn_pipeline
hn_pipeline_SET            :=
hn_pipeline_DEADLOCK       := stuttering
hn_pipeline_UNHIT          :=

# ----------------------------------------------------------------------------
# Build steps
# ----------------------------------------------------------------------------
hn_model_sed = $(foreach s,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(s))) *:\).*;/\1 $(word 2,$(subst =, ,$(s)));/')

define HN_MODEL_RUN_RULES
$(HN_MODEL_BUILD)/$(1).m: $(HN_MODEL_DIR)/$($(1)_SRC).m $(HN_MODEL_DIR)/hn_model.mk | hn-model-rumur
	@mkdir -p $(HN_MODEL_BUILD)
	sed -e '' $(call hn_model_sed,$($(1)_SET)) $$< > $$@
	@for s in $($(1)_SET); do \
	  grep -q "^  $$$${s%%=*} *: $$$${s#*=};" $$@ || { echo "$(1): constant $$$$s not set"; rm -f $$@; exit 1; }; \
	done

$(HN_MODEL_BUILD)/$(1).c: $(HN_MODEL_BUILD)/$(1).m
	$(RUMUR) --quiet --threads $(HN_MODEL_THREADS) --deadlock-detection $($(1)_DEADLOCK) \
	  --output $$@ $$<

$(HN_MODEL_BUILD)/$(1): $(HN_MODEL_BUILD)/$(1).c
	$(HN_MODEL_CC) -o $$@ $$<
endef

$(foreach r,$(HN_MODEL_RUNS),$(eval $(call HN_MODEL_RUN_RULES,$(r))))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: hn-model hn-model-rumur

hn-model-rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { \
	  if [ "$$(id -u)" = 0 ]; then SUDO=; else SUDO=sudo; fi; \
	  $$SUDO apt-get install -y rumur || { $$SUDO apt-get update && $$SUDO apt-get install -y rumur; }; }
	@$(RUMUR) --version

# Runs one at a time on HN_MODEL_THREADS threads. The verifier counts an
# unhit cover as an error, so a run passes when it has a state count, no
# error trace, and no error other than the unhit covers its _UNHIT allows.
hn-model: $(foreach r,$(HN_MODEL_RUNS),$(HN_MODEL_BUILD)/$(r))
	@status=0; \
	$(foreach r,$(HN_MODEL_RUNS),unhit_$(r)='$($(r)_UNHIT)';) \
	for run in $(HN_MODEL_RUNS); do \
	  log=$(HN_MODEL_BUILD)/$$run.log; \
	  start=$$(date +%s); \
	  TIMEFORMAT='%U %S'; \
	  { time timeout $(HN_MODEL_TIMEOUT) $(HN_MODEL_BUILD)/$$run > $$log 2>&1; } 2> $$log.cpu; rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  cpu=$$(awk '{printf "%d", $$1 + $$2}' $$log.cpu); \
	  states=$$(grep -E '^[[:space:]]+[0-9]+ states,' $$log | tail -1 | sed 's/^[[:space:]]*//'); \
	  hit=$$(grep -cE '^[[:space:]]*cover ".*" hit [0-9]+ times' $$log); \
	  missed=$$(grep -E '^[[:space:]]*cover ".*" not hit' $$log | sed 's/^[[:space:]]*//'); \
	  nmissed=$$(grep -cE '^[[:space:]]*cover ".*" not hit' $$log); \
	  errors=$$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) error(s) found.*/\1/p' $$log | tail -1); \
	  allowed=unhit_$$run; allowed=$${!allowed}; \
	  printf '%-20s %s wall %s s, cpu %s s, covers %s hit %s not hit\n' $$run \
	    "$${states:-no state count,}" $$seconds $$cpu $$hit $$nmissed; \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$run: not finished within $(HN_MODEL_TIMEOUT) s"; status=1; \
	  elif [ -z "$$states" ] || grep -q 'error trace' $$log; then \
	    grep -E 'failed|deadlock|error' $$log | head -5; \
	    echo "$$run: FAILED, trace in $$log"; status=1; \
	  elif [ -n "$$errors" ] && [ "$$errors" != "$$nmissed" ]; then \
	    echo "$$run: FAILED, $$errors errors with $$nmissed covers not hit"; status=1; \
	  elif [ $$nmissed -gt 0 ] && { [ -z "$$allowed" ] || \
	         grep -vE "cover \"($$allowed)\" not hit" <<< "$$missed" | grep -q .; }; then \
	    echo "$$missed"; echo "$$run: FAILED, cover not hit"; status=1; \
	  elif [ $$hit -eq 0 ]; then \
	    echo "$$run: FAILED, no cover hit"; status=1; \
	  fi; \
	done; \
	exit $$status
