# ============================================================================
# model.mk : rumur runs of the protocol and pipeline models
# ============================================================================

MODEL_DIR     ?= model
MODEL_BUILD   ?= build/model
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300
MODEL_CC      ?= cc -O2 -mcx16 -pthread
RUMUR         ?= rumur

# ----------------------------------------------------------------------------
# Runs: name, model file, constants changed from the file, deadlock mode
# ----------------------------------------------------------------------------
MODEL_RUNS := protocol_line protocol_pair protocol_three pipeline

protocol_line_SRC       := jl2_protocol
protocol_line_SET       := ADDR_COUNT=1 OPEN_LIMIT=3 DRAIN_CHECK=1
protocol_line_DEADLOCK  := stuck

protocol_pair_SRC       := jl2_protocol
protocol_pair_SET       := CACHE_COUNT=2 OPEN_LIMIT=2 DRAIN_CHECK=1
protocol_pair_DEADLOCK  := stuck

# Every feature on, with both lines queued at once. At two open
# transactions the run does not finish in five minutes, even with the
# features split over two runs.
protocol_three_SRC      := jl2_protocol
protocol_three_SET      := OPEN_LIMIT=1 IQ_DEPTH=2 DRAIN_CHECK=1 SPLIT_ACKS=1 STORE_AT_GRANT=1 \
                           FENCE_MODEL=1
protocol_three_DEADLOCK := stuck

# One replay slot. With two the run took 431 s.
pipeline_SRC            := jl2_pipeline
pipeline_SET            := REPLAY_DEPTH=1
pipeline_DEADLOCK       := stuttering

# ----------------------------------------------------------------------------
# Build steps
# ----------------------------------------------------------------------------
model_sed = $(foreach s,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(s))) *:\).*;/\1 $(word 2,$(subst =, ,$(s)));/')

# A constant that the sed did not set fails the build, so a renamed
# constant cannot leave a run at the file's value.
define MODEL_RUN_RULES
$(MODEL_BUILD)/$(1).m: $(MODEL_DIR)/$($(1)_SRC).m $(MODEL_DIR)/model.mk | model-rumur
	@mkdir -p $(MODEL_BUILD)
	sed -e '' $(call model_sed,$($(1)_SET)) $$< > $$@
	@for s in $($(1)_SET); do \
	  grep -q "^  $$$${s%%=*} *: $$$${s#*=};" $$@ || { echo "$(1): constant $$$$s not set"; rm -f $$@; exit 1; }; \
	done

$(MODEL_BUILD)/$(1).c: $(MODEL_BUILD)/$(1).m
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection $($(1)_DEADLOCK) \
	  $($(1)_FLAGS) --output $$@ $$<

$(MODEL_BUILD)/$(1): $(MODEL_BUILD)/$(1).c
	$(MODEL_CC) -o $$@ $$<
endef

$(foreach r,$(MODEL_RUNS),$(eval $(call MODEL_RUN_RULES,$(r))))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: model model-rumur

model-rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { \
	  if [ "$$(id -u)" = 0 ]; then SUDO=; else SUDO=sudo; fi; \
	  $$SUDO apt-get install -y rumur || { $$SUDO apt-get update && $$SUDO apt-get install -y rumur; }; }
	@$(RUMUR) --version

# Runs one at a time, each on MODEL_THREADS threads. A run fails on any error,
# invariant, assertion or deadlock report, and when it does not finish. The
# home node models of model/hn_model.mk run first when that file is present.
# Its targets are read after this file, so the prerequisite is expanded a
# second time.
.SECONDEXPANSION:
model: $$(HN_MODEL_TARGETS) $(foreach r,$(MODEL_RUNS),$(MODEL_BUILD)/$(r))
	@status=0; \
	for run in $(MODEL_RUNS); do \
	  log=$(MODEL_BUILD)/$$run.log; \
	  start=$$(date +%s); \
	  TIMEFORMAT='%U %S'; \
	  { time timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$$run > $$log 2>&1; } 2> $$log.cpu; rc=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  cpu=$$(awk '{printf "%d", $$1 + $$2}' $$log.cpu); \
	  states=$$(grep -E '^[[:space:]]+[0-9]+ states,' $$log | tail -1 | sed 's/^[[:space:]]*//'); \
	  printf '%-14s %s wall %s s, cpu %s s\n' $$run "$$states" $$seconds $$cpu; \
	  if [ $$rc -eq 124 ]; then \
	    echo "$$run: not finished within $(MODEL_TIMEOUT) s"; status=1; \
	  elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $$log; then \
	    grep -E 'failed|deadlock|error' $$log | head -5; \
	    echo "$$run: FAILED, trace in $$log"; status=1; \
	  fi; \
	done; \
	exit $$status

# Home node models
-include model/hn_model.mk
