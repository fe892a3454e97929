# Crossbar unit tests and lint, builds given as CUs x banks x buffer depth

XBAR_DIR := $(CURDIR)/build/xbar
XBAR_BUILDS := 2x1x1 4x2x4 16x8x2
XBAR_TESTS := random reserved throughput latency reset
XBAR_SEED := 7
XBAR_RTL := $(addprefix $(CURDIR)/,rtl/common/rz_pkg.sv rtl/common/rz_fifo.sv rtl/common/rz_rr_arb.sv \
  $(shell cat $(CURDIR)/rtl/xbar/rz_xbar.f))
XBAR_TB := $(CURDIR)/dv/xbar/rz_xbar_tb.sv

.PHONY: test-xbar lint-xbar

$(XBAR_DIR)/%/Vrz_xbar_tb: $(XBAR_RTL) $(XBAR_TB)
	@mkdir -p $(@D)
	@IFS=x read cu bk depth <<< "$*"; \
	verilator --binary --timing --assert -j 2 --Mdir $(@D) -o Vrz_xbar_tb --top-module rz_xbar_tb $(CURDIR)/dv/xbar/xbar_lint.vlt \
	  -GNumCu=$$cu -GNumBanks=$$bk -GXbarDepth=$$depth $(XBAR_RTL) $(XBAR_TB) > $(@D)/build.log 2>&1

test-xbar:
	@rc=0; for b in $(XBAR_BUILDS); do \
	  bin=$(XBAR_DIR)/$$b/Vrz_xbar_tb; \
	  built=1; $(MAKE) --no-print-directory $$bin || built=0; \
	  for t in $(XBAR_TESTS); do \
	    log=$(XBAR_DIR)/$$b/$$t.log; \
	    if [ $$built = 0 ]; then \
	      echo "FAIL xbar $$b $$t (build failed, see $(XBAR_DIR)/$$b/build.log)"; rc=1; \
	    elif $$bin +test=$$t +verilator+seed+$(XBAR_SEED) +verilator+rand+reset+2 > $$log 2>&1 \
	        && grep -q '^PASS' $$log; then \
	      grep '^PASS' $$log; \
	    else \
	      echo "FAIL xbar $$b $$t (see $$log)"; rc=1; \
	    fi; \
	  done; \
	done; exit $$rc

lint-xbar:
	@set -e; for b in $(XBAR_BUILDS); do \
	  IFS=x read cu bk depth <<< "$$b"; \
	  verilator --lint-only -Wall $(CURDIR)/dv/xbar/xbar_lint.vlt $(XBAR_RTL) $(CURDIR)/dv/xbar/rz_xbar_build.sv \
	    --top-module rz_xbar_build -GNumCu=$$cu -GNumBanks=$$bk -GXbarDepth=$$depth; \
	  slang -q $(XBAR_RTL) $(CURDIR)/dv/xbar/rz_xbar_build.sv --top rz_xbar_build \
	    -G NumCu=$$cu -G NumBanks=$$bk -G XbarDepth=$$depth; \
	  echo "PASS lint xbar $$b"; \
	done
