# L1 data cache unit testbench

L1_BUILD := $(CURDIR)/build/l1
L1_TIMEOUT ?= 600
L1_COMMON := rtl/common/rz_pkg.sv rtl/common/rz_fifo.sv rtl/common/rz_rr_arb.sv \
	rtl/common/rz_ram_sp.sv rtl/common/rz_ram_1r1w.sv rtl/common/rz_plru_tree.sv
L1_SOURCES := $(L1_COMMON) $(shell cat $(CURDIR)/rtl/l1/rz_l1.f) $(CURDIR)/rtl/l1/rz_l1.f $(CURDIR)/dv/l1/tb_l1.sv

# Builds: eight banks with four sync slots, one bank with one sync slot, both
# with two normal crosspoint entries, and eight banks with the default one
L1_CONFIGS := b8 b1 b8d1
L1_PARAMS_b8 := -GNumBanks=8 -GSyncSlots=4
L1_PARAMS_b1 := -GNumBanks=1 -GSyncSlots=1
L1_PARAMS_b8d1 := -GNumBanks=8 -GSyncSlots=4 -GXbarDepth=1
L1_TESTS_b8 := smoke latency hits_under_misses dr1 dr2 dr6 dr7 dr8 dr9 lane_behind sync_slots \
	atomic_behind_reserved flash_fill flush wcb_full system_release system_acquire acquire_fence fence_group \
	fence_split credit_send_cycle reset_first fill_handshake random:1 random:2 random:3 random:4 random:5 random:6
L1_TESTS_b1 := smoke hits_under_misses dr1 dr2 dr6 dr7 dr8 lane_behind sync_slots atomic_behind_reserved \
	flash_fill flush wcb_full system_release system_acquire acquire_fence fence_group credit_send_cycle \
	reset_first fill_handshake random:11 random:12 random:13
L1_TESTS_b8d1 := smoke latency dr9 credit_send_cycle fill_handshake wcb_full fence_group fence_split \
	atomic_behind_reserved random:21 random:22

# A test is name or name:seed, and the seed is 1 when none is given
l1_results = $(foreach t,$(L1_TESTS_$(1)),$(L1_BUILD)/$(1)/$(firstword $(subst :, ,$(t))).$(or $(word 2,$(subst :, ,$(t))),1).result)

L1_BINARIES := $(foreach c,$(L1_CONFIGS),$(L1_BUILD)/$(c)/Vtb_l1)
L1_RESULTS := $(foreach c,$(L1_CONFIGS),$(call l1_results,$(c)))

.PHONY: test-l1

$(L1_BUILD)/%/Vtb_l1: $(L1_SOURCES)
	@mkdir -p $(L1_BUILD)/$*
	+@verilator --binary --timing --assert $(COV_VFLAGS) $(call unit_build,$(VERILATOR_OPT)) -Wno-fatal --x-assign unique --x-initial unique \
	  -Mdir $(L1_BUILD)/$* -o Vtb_l1 --top-module tb_l1 $(L1_PARAMS_$*) \
	  $(L1_COMMON) -f rtl/l1/rz_l1.f dv/l1/tb_l1.sv \
	  > $(L1_BUILD)/$*/build.log 2>&1 \
	  || { echo "FAIL l1 $* build failed (see $(L1_BUILD)/$*/build.log)"; exit 1; }

$(foreach c,$(L1_CONFIGS),$(eval $(call l1_results,$(c)): $(L1_BUILD)/$(c)/Vtb_l1))

$(L1_BUILD)/%.result: FORCE
	@config=$(notdir $(@D)); run=$(basename $(@F)); name=$${run%.*}; seed=$${run##*.}; \
	log=$(@D)/$$name-$$seed.log; \
	timeout $(L1_TIMEOUT) $(@D)/Vtb_l1 +test=$$name +seed=$$seed +verilator+rand+reset+2 \
	  +verilator+seed+$$seed > $$log 2>&1; \
	if grep -q "^PASS $$name" $$log && ! grep -q "%Error\|Assertion failed" $$log; then \
	  echo "PASS l1 $$config $$name seed $$seed"; \
	else \
	  echo "FAIL l1 $$config $$name seed $$seed ($$log)"; \
	fi > $@

test-l1: $(L1_RESULTS)
	@$(call report,$^)
