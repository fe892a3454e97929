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
DET_TB_INC := $(CURDIR)/dv/det/tb_rz_scope_detector_tests.svh

.PHONY: test-det lint-det

$(DET_DIR)/%/Vtb: $(DET_RTL) $(DET_TB) $(DET_TB_INC)
	@mkdir -p $(@D)
	@IFS=x read cu bk det slots <<< "$*"; \
	verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style --Mdir $(@D)/obj -o $(@D)/Vtb \
	  --top-module tb_rz_scope_detector -I$(CURDIR)/dv/det \
	  -GNumCu=$$cu -GNumBanks=$$bk -GDetEntries=$$det -GSyncSlots=$$slots \
	  $(DET_RTL) $(DET_TB) > $(@D)/build.log 2>&1

# Directed tests run on the builds with four CUs or more, random traffic on all
test-det:
	@rc=0; for b in $(DET_BUILDS); do \
	  bin=$(DET_DIR)/$$b/Vtb; \
	  built=1; $(MAKE) -s --no-print-directory -f $(CURDIR)/dv/det/det.mk $$bin || built=0; \
	  tests=""; \
	  if [ "$${b%%x*}" -ge 4 ]; then tests="$(DET_DIRECTED)"; fi; \
	  for s in $(DET_SEEDS); do tests="$$tests random:$$s"; done; \
	  for t in $$tests; do \
	    name=$${t%%:*}; seed=1; case $$t in *:*) seed=$${t##*:};; esac; \
	    log=$(DET_DIR)/$$b/$${t/:/_}.log; \
	    if [ $$built = 0 ]; then \
	      echo "FAIL det $$b $$t (build failed, see $(DET_DIR)/$$b/build.log)"; rc=1; \
	    elif $$bin +test=$$name +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	        && grep -q "^PASS det/$$name" $$log; then \
	      echo "PASS det $$b $$t"; \
	    else \
	      echo "FAIL det $$b $$t (see $$log)"; rc=1; \
	    fi; \
	  done; \
	done; exit $$rc

lint-det:
	@set -e; for b in $(DET_LINT_BUILDS); do \
	  IFS=x read cu bk det <<< "$$b"; \
	  verilator --quiet --lint-only -Wall $(CURDIR)/dv/det/det_lint.vlt $(DET_RTL) $(CURDIR)/dv/det/rz_det_build.sv \
	    --top-module rz_det_build -GNumCu=$$cu -GNumBanks=$$bk -GDetEntries=$$det; \
	  slang -q $(DET_RTL) $(CURDIR)/dv/det/rz_det_build.sv --top rz_det_build \
	    -G NumCu=$$cu -G NumBanks=$$bk -G DetEntries=$$det; \
	  echo "PASS lint det $$b"; \
	done
