# Scope promotion models, checked with rumur outside CI

MODEL_DIR := $(CURDIR)/build/model
MODEL_SRC := $(CURDIR)/dv/murphi
MODEL_RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_CFLAGS ?= -O2 -mcx16
MODEL_TIMEOUT ?= 300
MODEL_THREADS ?= 2
# model:scenario[:NAME=value,...], the scenario a number, a range (1-4) or 0 for all
MODEL_RUNS := msg:1-4 msg:5-8 msg:1-4:LANE_DEPTH=2 msg:5-8:LANE_DEPTH=2 pipe:0

# One run: model name, scenario or range of scenarios (2-5), constant
# overrides (NAME=value ...).
# A verifier that finds an error, or runs past MODEL_TIMEOUT seconds, fails.
define model_run
  name=$(1); scen=$(2); sets="$(3)"; tag=$$name-$$scen; \
  for kv in $$sets; do tag=$$tag-$${kv%%=*}-$${kv#*=}; done; \
  case $$scen in \
    *-*) sets="FIRST_SCENARIO=$${scen%-*} LAST_SCENARIO=$${scen#*-} $$sets"; scen=0;; \
  esac; \
  script=$(MODEL_DIR)/$$tag.sed; \
  printf 's/^\\(  SCENARIO :\\).*/\\1 %s;/\n' $$scen > $$script; \
  for kv in $$sets; do \
    printf 's/^\\(  %s :\\).*/\\1 %s;/\n' $${kv%%=*} $${kv#*=} >> $$script; \
  done; \
  built=$$(date +%s); \
  rm -f $(MODEL_DIR)/$$tag $(MODEL_DIR)/$$tag.log; \
  sed -f $$script $(MODEL_SRC)/rz_promotion_$$name.m > $(MODEL_DIR)/$$tag.m && \
  $(MODEL_RUMUR) --quiet --deadlock-detection stuck --colour off --threads $(MODEL_THREADS) \
    --output $(MODEL_DIR)/$$tag.c $(MODEL_DIR)/$$tag.m && \
  $(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$$tag $(MODEL_DIR)/$$tag.c -lpthread || \
    { echo "model $$tag: FAIL, does not build"; exit 1; }; \
  start=$$(date +%s); built=$$(( start - built )); \
  timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$tag > $(MODEL_DIR)/$$tag.log 2>&1; rc=$$?; \
  secs=$$(( $$(date +%s) - start )); \
  states=$$(sed -n 's/^\s*\([0-9]*\) states, .*/\1/p' $(MODEL_DIR)/$$tag.log); \
  if [ $$rc -eq 0 ]; then \
    echo "model $$tag: pass, $$states states, checked in $$secs s, built in $$built s"; \
  elif [ $$rc -eq 124 ]; then \
    echo "model $$tag: FAIL, over $(MODEL_TIMEOUT) s"; false; \
  else \
    echo "model $$tag: FAIL, $$(grep -m1 -E 'Assertion failed|Invariant|deadlock|liveness' $(MODEL_DIR)/$$tag.log | sed 's/^\s*//')"; \
    echo "  trace in $(MODEL_DIR)/$$tag.log"; false; \
  fi
endef

.PHONY: model model-one

model:
	@mkdir -p $(MODEL_DIR)
	@fail=0; for run in $(MODEL_RUNS); do \
	  model=$${run%%:*}; rest=$${run#*:}; scenario=$${rest%%:*}; overrides=; \
	  case $$rest in *:*) overrides=$$(echo $${rest#*:} | tr , ' ');; esac; \
	  ( $(call model_run,$$model,$$scenario,$$overrides) ) || fail=1; \
	done; exit $$fail

# make model-one MODEL_NAME=msg MODEL_SCENARIO=3 MODEL_SET="FIX_AGENT_KEEPS_PENDING=false"
MODEL_NAME ?= msg
MODEL_SCENARIO ?= 0
MODEL_SET ?=

model-one:
	@mkdir -p $(MODEL_DIR)
	@$(call model_run,$(MODEL_NAME),$(MODEL_SCENARIO),$(MODEL_SET))
