# Scope-mismatch detector unit tests and lint. Builds are CUs x banks x
# detector entries x sync slots.

SHELL := /bin/bash
DET_DIR := $(CURDIR)/build/det
DET_BUILDS := 16x8x256x4 4x2x64x2 2x1x64x1
DET_LINT_BUILDS := 16x8x256 4x2x64 2x1x64
DET_DIRECTED := message_passing own_acquire two_promoters evict_race fresh_drain back_to_back \
  shared_word agent_release seen_bit fence barrier reset full_row
DET_SEEDS := 1 2 3
DET_RTL := $(addprefix $(CURDIR)/,rtl/common/rz_pkg.sv rtl/common/rz_ram_1r1w.sv \
  $(shell cat $(CURDIR)/rtl/det/rz_det.f))
DET_TB := $(CURDIR)/dv/det/tb_rz_scope_detector.sv
DET_TB += $(CURDIR)/dv/formal/rz_det_props.sv
DET_TB_INC := $(CURDIR)/dv/det/tb_rz_scope_detector_tests.svh

# Directed tests run on the builds with four CUs or more, random traffic on all
det_tests = $(if $(filter 1 2 3,$(firstword $(subst x, ,$(1)))),,$(addsuffix .1,$(DET_DIRECTED))) \
  $(addprefix random.,$(DET_SEEDS))
det_results = $(foreach t,$(call det_tests,$(1)),$(DET_DIR)/$(1)/$(t).result)

DET_BINARIES := $(foreach b,$(DET_BUILDS),$(DET_DIR)/$(b)/Vtb)
DET_RESULTS := $(foreach b,$(DET_BUILDS),$(call det_results,$(b)))
LINT_DET_RESULTS := $(foreach b,$(DET_LINT_BUILDS),$(DET_DIR)/lint/$(b).result)

.PHONY: test-det lint-det

$(DET_DIR)/%/Vtb: $(DET_RTL) $(DET_TB) $(DET_TB_INC)
	@mkdir -p $(@D)
	+@IFS=x read cu bk det slots <<< "$*"; \
	verilator --binary --timing --assert $(COV_VFLAGS) $(call unit_build,$(VERILATOR_OPT)) -Wno-fatal -Wno-lint -Wno-style \
	  --Mdir $(@D)/obj -o $(@D)/Vtb --top-module tb_rz_scope_detector -Idv/det \
	  -GNumCu=$$cu -GNumBanks=$$bk -GDetEntries=$$det -GSyncSlots=$$slots \
	  $(call relative,$(DET_RTL) $(DET_TB)) > $(@D)/build.log 2>&1 \
	  || { echo "FAIL det $* build failed (see $(@D)/build.log)"; exit 1; }

$(foreach b,$(DET_BUILDS),$(eval $(call det_results,$(b)): $(DET_DIR)/$(b)/Vtb))

$(DET_DIR)/%.result: FORCE
	@build=$(notdir $(@D)); run=$(basename $(@F)); name=$${run%.*}; seed=$${run##*.}; \
	log=$(@D)/$$run.log; \
	if $(@D)/Vtb +test=$$name +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	    && grep -q "^PASS det/$$name" $$log; then \
	  echo "PASS det $$build $$name seed $$seed"; \
	else \
	  echo "FAIL det $$build $$name seed $$seed (see $$log)"; \
	fi > $@

test-det: $(DET_RESULTS)
	@$(call report,$^)

$(DET_DIR)/lint/%.result: FORCE
	@mkdir -p $(@D)
	@IFS=x read cu bk det <<< "$*"; log=$(@D)/$*.log; \
	if verilator --quiet --lint-only -Wall $(CURDIR)/dv/det/det_lint.vlt $(DET_RTL) $(CURDIR)/dv/det/rz_det_build.sv \
	      --top-module rz_det_build -GNumCu=$$cu -GNumBanks=$$bk -GDetEntries=$$det > $$log 2>&1 \
	    && slang -q $(DET_RTL) $(CURDIR)/dv/det/rz_det_build.sv --top rz_det_build \
	      -G NumCu=$$cu -G NumBanks=$$bk -G DetEntries=$$det >> $$log 2>&1; then \
	  echo "PASS lint det $*"; \
	else \
	  echo "FAIL lint det $* (see $$log)"; \
	fi > $@

lint-det: $(LINT_DET_RESULTS)
	@$(call report,$^)
