# ============================================================================
# model.mk : rumur runs of the protocol and pipeline models
# ============================================================================

MODEL_DIR     ?= model
MODEL_BUILD   ?= build/model
MODEL_THREADS ?= 3
MODEL_TIMEOUT ?= 900
MODEL_CC      ?= cc -O2 -mcx16 -pthread
RUMUR         ?= rumur

# ----------------------------------------------------------------------------
# Runs: name, model file, constants changed from the file, deadlock mode
# ----------------------------------------------------------------------------
MODEL_RUNS := protocol_line protocol_pair protocol pipeline

protocol_line_SRC      := jl2_protocol
protocol_line_SET      := ADDR_COUNT=1 OPEN_LIMIT=3 DRAIN_CHECK=1
protocol_line_DEADLOCK := stuck

protocol_pair_SRC      := jl2_protocol
protocol_pair_SET      := CACHE_COUNT=2 OPEN_LIMIT=2 DRAIN_CHECK=1
protocol_pair_DEADLOCK := stuck

protocol_SRC           := jl2_protocol
protocol_SET           := OPEN_LIMIT=2 DRAIN_CHECK=1 SPLIT_ACKS=0 STORE_AT_GRANT=0 FENCE_MODEL=0
protocol_DEADLOCK      := stuck

pipeline_SRC           := jl2_pipeline
pipeline_SET           :=
pipeline_DEADLOCK      := stuttering

# Every feature on, both lines queued at once, and no limit on open
# transactions at the default of six (three caches, two lines). It runs only
# in make model-full.
FULL_OPEN_LIMIT ?= 6
FULL_MEMORY_KB  ?= 5000000
FULL_TIMEOUT    ?= 21600

protocol_full_SRC      := jl2_protocol
protocol_full_SET      := OPEN_LIMIT=$(FULL_OPEN_LIMIT) IQ_DEPTH=2 DRAIN_CHECK=1 SPLIT_ACKS=1 \
                          STORE_AT_GRANT=1 FENCE_MODEL=1
protocol_full_DEADLOCK := stuck
protocol_full_FLAGS    := --symmetry-reduction heuristic --pack-state on --set-capacity 1073741824

# ----------------------------------------------------------------------------
# Build steps
# ----------------------------------------------------------------------------
model_sed = $(foreach s,$(1),-e 's/^\(  $(word 1,$(subst =, ,$(s))) *:\).*;/\1 $(word 2,$(subst =, ,$(s)));/')

define MODEL_RUN_RULES
$(MODEL_BUILD)/$(1).m: $(MODEL_DIR)/$($(1)_SRC).m | model-rumur
	@mkdir -p $(MODEL_BUILD)
	sed -e '' $(call model_sed,$($(1)_SET)) $$< > $$@

$(MODEL_BUILD)/$(1).c: $(MODEL_BUILD)/$(1).m
	$(RUMUR) --quiet --threads $(MODEL_THREADS) --deadlock-detection $($(1)_DEADLOCK) \
	  $($(1)_FLAGS) --output $$@ $$<

$(MODEL_BUILD)/$(1): $(MODEL_BUILD)/$(1).c
	$(MODEL_CC) -o $$@ $$<
endef

$(foreach r,$(MODEL_RUNS) protocol_full,$(eval $(call MODEL_RUN_RULES,$(r))))

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: model model-full model-rumur

model-rumur:
	@command -v $(RUMUR) >/dev/null 2>&1 || { \
	  if [ "$$(id -u)" = 0 ]; then SUDO=; else SUDO=sudo; fi; \
	  $$SUDO apt-get install -y rumur || { $$SUDO apt-get update && $$SUDO apt-get install -y rumur; }; }
	@$(RUMUR) --version

# Runs one at a time, each on MODEL_THREADS threads. A run fails on any error,
# invariant, assertion or deadlock report, and when it does not finish.
model: $(foreach r,$(MODEL_RUNS),$(MODEL_BUILD)/$(r))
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

# The limit file is rebuilt when FULL_OPEN_LIMIT changes. The verifier runs
# under a virtual memory limit, so a seen set that outgrows it ends the run
# with an allocation failure, reported as a miss.
$(MODEL_BUILD)/protocol_full.m: $(MODEL_BUILD)/protocol_full.limit
$(MODEL_BUILD)/protocol_full.limit: FORCE_LIMIT
	@mkdir -p $(MODEL_BUILD)
	@echo $(FULL_OPEN_LIMIT) | cmp -s - $@ || echo $(FULL_OPEN_LIMIT) > $@

.PHONY: FORCE_LIMIT

model-full: $(MODEL_BUILD)/protocol_full
	@log=$(MODEL_BUILD)/protocol_full.log; \
	start=$$(date +%s); \
	( ulimit -v $(FULL_MEMORY_KB); \
	  timeout $(FULL_TIMEOUT) /usr/bin/time -v -o $$log.time stdbuf -oL $(MODEL_BUILD)/protocol_full ) \
	  > $$log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	states=$$(grep -E '^[[:space:]]+[0-9]+ states,' $$log | tail -1 | sed 's/^[[:space:]]*//'); \
	peak=$$(awk -F: '/Maximum resident/ {printf "%d MB", $$2 / 1024}' $$log.time); \
	printf 'protocol_full  open limit %s: %s wall %s s, peak %s\n' $(FULL_OPEN_LIMIT) \
	  "$${states:-no state count}" $$seconds "$$peak"; \
	if [ $$rc -eq 124 ]; then \
	  echo "protocol_full: not finished within $(FULL_TIMEOUT) s"; exit 1; \
	elif [ $$rc -ne 0 ] || ! grep -q 'No error found' $$log; then \
	  grep -E 'failed|deadlock|error|memory' $$log | head -5; \
	  echo "protocol_full: FAILED, see $$log"; exit 1; \
	fi
