# rz_mem_port unit testbench

MEM_BUILD := $(CURDIR)/build/mem
MEM_SRC := $(addprefix $(CURDIR)/,rtl/common/rz_pkg.sv rtl/common/rz_fifo.sv \
  rtl/common/rz_rr_arb.sv rtl/common/rz_ram_1r1w.sv $(shell cat $(CURDIR)/rtl/mem/rz_mem.f) \
  dv/mem/tb_rz_mem_port.sv)
MEM_SEED ?= 1

# Builds are named banks-per-port x wbq_depth. A one-bank port has only 64
# read IDs behind it, so read bandwidth is measured on two-bank builds only.
MEM_BUILDS := 2x16 1x16 2x8 2x24
MEM_TESTS_2x16 := random raw drain sparse errors reset bw_read bw_write
MEM_TESTS_1x16 := random raw drain sparse errors reset bw_write
MEM_TESTS_2x8 := random sparse bw_write
MEM_TESTS_2x24 := random sparse bw_write

.PHONY: test-mem

$(MEM_BUILD)/%/Vtb_rz_mem_port: $(MEM_SRC) $(CURDIR)/dv/mem/mem.mk
	@mkdir -p $(MEM_BUILD)/$*
	@verilator --binary --timing --assert --timescale 1ns/1ps -j 2 -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_rz_mem_port -GNumPortBanks=$(word 1,$(subst x, ,$*)) \
	  -GWbqDepth=$(word 2,$(subst x, ,$*)) --Mdir $(MEM_BUILD)/$* -o Vtb_rz_mem_port $(MEM_SRC) \
	  > $(MEM_BUILD)/$*/build.log 2>&1 \
	  || { echo "FAIL mem build $* (see $(MEM_BUILD)/$*/build.log)"; exit 1; }

test-mem: $(foreach b,$(MEM_BUILDS),$(MEM_BUILD)/$(b)/Vtb_rz_mem_port)
	@rc=0; \
	$(foreach b,$(MEM_BUILDS),for t in $(MEM_TESTS_$(b)); do \
	  log=$(MEM_BUILD)/$(b)/$$t.log; \
	  $(MEM_BUILD)/$(b)/Vtb_rz_mem_port +test=$$t +verilator+rand+reset+2 \
	    +verilator+seed+$(MEM_SEED) > $$log 2>&1; status=$$?; \
	  if [ $$status = 0 ] && grep -q "^PASS mem/$$t " $$log; then \
	    grep "^PASS mem/$$t " $$log; \
	  else \
	    echo "FAIL mem/$$t build $(b) (see $$log)"; rc=1; \
	  fi; \
	done;) \
	exit $$rc
