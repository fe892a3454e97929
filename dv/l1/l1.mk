# L1 data cache unit testbench

L1_BUILD := $(CURDIR)/build/l1
L1_TIMEOUT ?= 600
L1_COMMON := rtl/common/rz_pkg.sv rtl/common/rz_fifo.sv rtl/common/rz_rr_arb.sv \
	rtl/common/rz_ram_sp.sv rtl/common/rz_ram_1r1w.sv rtl/common/rz_plru_tree.sv
L1_SOURCES := $(L1_COMMON) $(shell cat $(CURDIR)/rtl/l1/rz_l1.f) $(CURDIR)/rtl/l1/rz_l1.f $(CURDIR)/dv/l1/tb_l1.sv

# Builds: eight banks with four sync slots, one bank with one sync slot
L1_CONFIGS := b8 b1
L1_PARAMS_b8 := -GNumBanks=8 -GSyncSlots=4
L1_PARAMS_b1 := -GNumBanks=1 -GSyncSlots=1
L1_TESTS_b8 := smoke latency hits_under_misses dr1 dr2 dr6 dr7 dr8 dr9 lane_behind sync_slots \
	flash_fill flush wcb_full system_release system_acquire random:1 random:2 random:3 random:4 random:5 random:6
L1_TESTS_b1 := smoke hits_under_misses dr1 dr2 dr6 dr7 dr8 lane_behind sync_slots flash_fill flush wcb_full \
	system_release system_acquire random:11 random:12 random:13

$(L1_BUILD)/%/Vtb_l1: $(L1_SOURCES)
	@mkdir -p $(L1_BUILD)/$*
	verilator --binary --timing --assert -Wno-fatal -j 2 --x-assign unique --x-initial unique \
	  -Mdir $(L1_BUILD)/$* -o Vtb_l1 --top-module tb_l1 $(L1_PARAMS_$*) \
	  $(addprefix $(CURDIR)/,$(L1_COMMON)) -f $(CURDIR)/rtl/l1/rz_l1.f $(CURDIR)/dv/l1/tb_l1.sv \
	  > $(L1_BUILD)/$*/build.log 2>&1 || (tail -30 $(L1_BUILD)/$*/build.log; exit 1)

.PHONY: test-l1
test-l1: $(foreach c,$(L1_CONFIGS),$(L1_BUILD)/$(c)/Vtb_l1)
	@rc=0; for config in $(L1_CONFIGS); do \
	  tests="$(L1_TESTS_b8)"; [ $$config = b1 ] && tests="$(L1_TESTS_b1)"; \
	  for entry in $$tests; do \
	    name=$${entry%%:*}; seed=1; [ "$$name" != "$$entry" ] && seed=$${entry##*:}; \
	    log=$(L1_BUILD)/$$config/$$name-$$seed.log; \
	    timeout $(L1_TIMEOUT) $(L1_BUILD)/$$config/Vtb_l1 +test=$$name +seed=$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$seed > $$log 2>&1; \
	    if grep -q "^PASS $$name" $$log && ! grep -q "%Error\|Assertion failed" $$log; then \
	      echo "PASS l1 $$config $$name seed $$seed"; \
	    else \
	      echo "FAIL l1 $$config $$name seed $$seed ($$log)"; rc=1; \
	    fi; \
	  done; \
	done; exit $$rc
