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
