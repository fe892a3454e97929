# Reference model and its C unit tests

REFMODEL_DIR := $(CURDIR)/dv/model
REFMODEL_BUILD := $(CURDIR)/build/model_c
REFMODEL_VLTSTD := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
REFMODEL_CC ?= gcc
REFMODEL_CFLAGS := -std=c11 -O2 -Wall -Werror -I$(REFMODEL_DIR) -I$(REFMODEL_VLTSTD)

REFMODEL_SOURCES := $(REFMODEL_DIR)/rz_ref.c $(REFMODEL_DIR)/test/test_rz_ref.c
REFMODEL_TEST := $(REFMODEL_BUILD)/test_rz_ref
REFMODEL_REPLAY := $(REFMODEL_BUILD)/replay_rz_ref

.PHONY: test-model model-replay

test-model: $(REFMODEL_TEST) $(REFMODEL_REPLAY)
	$(REFMODEL_TEST)

# Replays a trace written with RZ_REF_TRACE=<file>
model-replay: $(REFMODEL_REPLAY)

$(REFMODEL_TEST): $(REFMODEL_SOURCES) $(REFMODEL_DIR)/rz_ref.h
	@mkdir -p $(REFMODEL_BUILD)
	$(REFMODEL_CC) $(REFMODEL_CFLAGS) -o $@ $(REFMODEL_SOURCES)

$(REFMODEL_REPLAY): $(REFMODEL_DIR)/rz_ref.c $(REFMODEL_DIR)/test/replay_rz_ref.c $(REFMODEL_DIR)/rz_ref.h
	@mkdir -p $(REFMODEL_BUILD)
	$(REFMODEL_CC) $(REFMODEL_CFLAGS) -o $@ $(REFMODEL_DIR)/rz_ref.c $(REFMODEL_DIR)/test/replay_rz_ref.c

# Steps and time of the block order search on sys_mixed_words at 4x2, one
# line per seed. REFMODEL_SWEEP_ARGS takes the plusargs of a list entry.
REFMODEL_SWEEP_SEEDS ?= 1 2 3 4 5 6 7 8 9 10
REFMODEL_SWEEP_ARGS ?= +waves=8 +ops=80

.PHONY: model-mixed-sweep

model-mixed-sweep:
	+@$(MAKE) --no-print-directory tb-build TB_CONFIGS=4x2
	@mkdir -p $(REFMODEL_BUILD)/sweep; rc=0; \
	for seed in $(REFMODEL_SWEEP_SEEDS); do \
	  log=$(REFMODEL_BUILD)/sweep/sys_mixed_words_$$seed.log; \
	  $(CURDIR)/build/tb/4x2/Vrz_tb_top +test=sys_mixed_words +seed=$$seed +verilator+rand+reset+2 \
	    +verilator+seed+$$seed $(REFMODEL_SWEEP_ARGS) > $$log 2>&1; \
	  line=$$(grep '^rz_ref: block order search' $$log | tail -1); \
	  if grep -q '^TEST PASSED' $$log && [ -n "$$line" ]; then \
	    echo "PASS sys_mixed_words seed $$seed: $${line#rz_ref: block order search: }"; \
	  else \
	    echo "FAIL sys_mixed_words seed $$seed (see $$log)"; rc=1; \
	  fi; \
	done; exit $$rc
