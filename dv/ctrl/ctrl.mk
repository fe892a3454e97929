# rz_ctrl unit testbench

CTRL_BUILD := $(CURDIR)/build/ctrl
CTRL_SRC := $(addprefix $(CURDIR)/,rtl/common/rz_pkg.sv rtl/ctrl/rz_ctrl.sv dv/ctrl/tb_rz_ctrl.sv \
  dv/ctrl/rz_ctrl_test.c)
CTRL_BINARIES := $(CTRL_BUILD)/Vtb_rz_ctrl
CTRL_SEED ?= 1
CTRL_RESULTS := $(CTRL_BUILD)/regs.$(CTRL_SEED).result

.PHONY: test-ctrl

$(CTRL_BUILD)/Vtb_rz_ctrl: $(CTRL_SRC) $(CURDIR)/sw/rz_scc_regs.h $(CURDIR)/dv/ctrl/ctrl.mk
	@mkdir -p $(CTRL_BUILD)
	+@verilator --binary --timing --assert $(COV_VFLAGS) --timescale 1ns/1ps $(call unit_build,$(VERILATOR_OPT)) \
	  -Wno-fatal -Wno-lint -Wno-style --top-module tb_rz_ctrl --Mdir $(CTRL_BUILD) -o Vtb_rz_ctrl -CFLAGS -I../.. \
	  $(call relative,$(CTRL_SRC)) > $(CTRL_BUILD)/build.log 2>&1 \
	  || { echo "FAIL ctrl build (see $(CTRL_BUILD)/build.log)"; exit 1; }

$(CTRL_RESULTS): $(CTRL_BUILD)/Vtb_rz_ctrl FORCE
	@log=$(CTRL_BUILD)/regs.log; \
	if $(CTRL_BUILD)/Vtb_rz_ctrl +verilator+rand+reset+2 +verilator+seed+$(CTRL_SEED) > $$log 2>&1 \
	    && grep -q "^PASS ctrl/regs " $$log; then \
	  grep "^PASS ctrl/regs " $$log; \
	else \
	  echo "FAIL ctrl/regs (see $$log)"; \
	fi > $@

test-ctrl: $(CTRL_RESULTS)
	@$(call report,$^)
