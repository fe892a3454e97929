# Reference model and its C unit tests

MODEL_DIR := $(CURDIR)/dv/model
MODEL_BUILD := $(CURDIR)/build/model_c
MODEL_VLTSTD := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c11 -O2 -Wall -Werror -I$(MODEL_DIR) -I$(MODEL_VLTSTD)

MODEL_SOURCES := $(MODEL_DIR)/rz_ref.c $(MODEL_DIR)/test/test_rz_ref.c
MODEL_TEST := $(MODEL_BUILD)/test_rz_ref

.PHONY: test-model

test-model: $(MODEL_TEST)
	$(MODEL_TEST)

$(MODEL_TEST): $(MODEL_SOURCES) $(MODEL_DIR)/rz_ref.h
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SOURCES)
