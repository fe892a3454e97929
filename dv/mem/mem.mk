# rz_mem_port unit testbench

MEM_BUILD := $(CURDIR)/build/mem
MEM_SRC := $(addprefix $(CURDIR)/,rtl/common/rz_pkg.sv rtl/common/rz_fifo.sv \
  rtl/common/rz_rr_arb.sv rtl/common/rz_ram_1r1w.sv $(shell cat $(CURDIR)/rtl/mem/rz_mem.f) \
  dv/mem/tb_rz_mem_port.sv)
MEM_SRC += $(CURDIR)/dv/formal/rz_mem_props.sv
MEM_SEED ?= 1

# Builds are named banks-per-port x wbq_depth. A one-bank port has only 64
# read IDs behind it, so read bandwidth is measured on two-bank builds only.
# raw_same_cycle holds one bank off while the other hands over, so it needs
# two banks.
MEM_BUILDS := 2x16 1x16 2x8 2x24
MEM_TESTS_2x16 := random raw raw_same_cycle drain drain_same_cycle sparse errors reset bw_read \
  bw_write
MEM_TESTS_1x16 := random raw drain drain_same_cycle sparse errors reset bw_write
MEM_TESTS_2x8 := random raw_same_cycle drain_same_cycle sparse bw_write
MEM_TESTS_2x24 := random sparse bw_write

MEM_BINARIES := $(foreach b,$(MEM_BUILDS),$(MEM_BUILD)/$(b)/Vtb_rz_mem_port)
mem_results = $(foreach t,$(MEM_TESTS_$(1)),$(MEM_BUILD)/$(1)/$(t).$(MEM_SEED).result)
MEM_RESULTS := $(foreach b,$(MEM_BUILDS),$(call mem_results,$(b)))

.PHONY: test-mem

$(MEM_BUILD)/%/Vtb_rz_mem_port: $(MEM_SRC) $(CURDIR)/dv/mem/mem.mk
	@mkdir -p $(MEM_BUILD)/$*
	+@verilator --binary --timing --assert $(COV_VFLAGS) --timescale 1ns/1ps $(call unit_build,$(VERILATOR_OPT)) \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_rz_mem_port -GNumPortBanks=$(word 1,$(subst x, ,$*)) \
	  -GWbqDepth=$(word 2,$(subst x, ,$*)) --Mdir $(MEM_BUILD)/$* -o Vtb_rz_mem_port $(call relative,$(MEM_SRC)) \
	  > $(MEM_BUILD)/$*/build.log 2>&1 \
	  || { echo "FAIL mem build $* (see $(MEM_BUILD)/$*/build.log)"; exit 1; }

$(foreach b,$(MEM_BUILDS),$(eval $(call mem_results,$(b)): $(MEM_BUILD)/$(b)/Vtb_rz_mem_port))

$(MEM_BUILD)/%.result: FORCE
	@build=$(notdir $(@D)); run=$(basename $(@F)); name=$${run%.*}; seed=$${run##*.}; \
	log=$(@D)/$$name.log; \
	if $(@D)/Vtb_rz_mem_port +test=$$name +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1 && grep -q "^PASS mem/$$name " $$log; then \
	  grep "^PASS mem/$$name " $$log; \
	else \
	  echo "FAIL mem/$$name build $$build (see $$log)"; \
	fi > $@

test-mem: $(MEM_RESULTS)
	@$(call report,$^)
