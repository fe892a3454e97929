# Crossbar unit tests and lint, builds given as CUs x banks x buffer depth

XBAR_DIR := $(CURDIR)/build/xbar
XBAR_BUILDS := 2x1x1 4x2x4 16x8x1
XBAR_TESTS := random reserved throughput latency reset credit_send fence
XBAR_SEED := 7
XBAR_RTL := $(addprefix $(CURDIR)/,rtl/common/rz_pkg.sv rtl/common/rz_rr_arb.sv \
  $(shell cat $(CURDIR)/rtl/xbar/rz_xbar.f))
XBAR_TB := $(CURDIR)/dv/xbar/rz_xbar_tb.sv
XBAR_TB += $(CURDIR)/dv/formal/rz_xbar_props.sv

XBAR_BINARIES := $(foreach b,$(XBAR_BUILDS),$(XBAR_DIR)/$(b)/Vrz_xbar_tb)
xbar_results = $(foreach t,$(XBAR_TESTS),$(XBAR_DIR)/$(1)/$(t).$(XBAR_SEED).result)
XBAR_RESULTS := $(foreach b,$(XBAR_BUILDS),$(call xbar_results,$(b)))

.PHONY: test-xbar lint-xbar

$(XBAR_DIR)/%/Vrz_xbar_tb: $(XBAR_RTL) $(XBAR_TB) $(CURDIR)/dv/xbar/rz_xbar_tb_trace.svh
	@mkdir -p $(@D)
	+@IFS=x read cu bk depth <<< "$*"; \
	verilator --binary --timing --assert $(COV_VFLAGS) $(call unit_build,$(VERILATOR_OPT)) --Mdir $(@D) -o Vrz_xbar_tb \
	  --top-module rz_xbar_tb dv/xbar/xbar_lint.vlt -GNumCu=$$cu -GNumBanks=$$bk -GXbarDepth=$$depth \
	  $(call relative,$(XBAR_RTL) $(XBAR_TB)) > $(@D)/build.log 2>&1 \
	  || { echo "FAIL xbar $* build failed (see $(@D)/build.log)"; exit 1; }

$(foreach b,$(XBAR_BUILDS),$(eval $(call xbar_results,$(b)): $(XBAR_DIR)/$(b)/Vrz_xbar_tb))

$(XBAR_DIR)/%.result: FORCE
	@build=$(notdir $(@D)); run=$(basename $(@F)); name=$${run%.*}; seed=$${run##*.}; \
	log=$(@D)/$$name.log; \
	if $(@D)/Vrz_xbar_tb +test=$$name +verilator+seed+$$seed +verilator+rand+reset+2 > $$log 2>&1 \
	    && grep -q '^PASS' $$log; then \
	  grep '^PASS' $$log; \
	else \
	  echo "FAIL xbar $$build $$name (see $$log)"; \
	fi > $@

test-xbar: $(XBAR_RESULTS)
	@$(call report,$^)

lint-xbar:
	@set -e; for b in $(XBAR_BUILDS); do \
	  IFS=x read cu bk depth <<< "$$b"; \
	  verilator --lint-only -Wall $(CURDIR)/dv/xbar/xbar_lint.vlt $(XBAR_RTL) $(CURDIR)/dv/xbar/rz_xbar_build.sv \
	    --top-module rz_xbar_build -GNumCu=$$cu -GNumBanks=$$bk -GXbarDepth=$$depth; \
	  slang -q $(XBAR_RTL) $(CURDIR)/dv/xbar/rz_xbar_build.sv --top rz_xbar_build \
	    -G NumCu=$$cu -G NumBanks=$$bk -G XbarDepth=$$depth; \
	  echo "PASS lint xbar $$b"; \
	done

# Port traces of every crossbar test on two revisions, as for the bank
TRACE_BASE ?= main
TRACE_BRANCH ?= HEAD

.PHONY: trace-xbar
trace-xbar:
	@python3 $(CURDIR)/dv/l2/trace_compare.py xbar $(TRACE_BASE) $(TRACE_BRANCH) --jobs $(JOBS)
