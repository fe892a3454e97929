# rz_l2_retire unit testbench, run in Icarus Verilog

RETIRE_BUILD := $(CURDIR)/build/retire
RETIRE_RTL := $(addprefix $(CURDIR)/,rtl/l2/rz_l2_pkg.sv rtl/l2/rz_l2_retire.sv)
RETIRE_TB := $(CURDIR)/dv/l2/tb_rz_l2_retire.sv
RETIRE_SEED ?= 1
RETIRE_TESTS := count merge pop forward random

RETIRE_BINARIES := $(RETIRE_BUILD)/tb_rz_l2_retire.vvp
RETIRE_RESULTS := $(foreach t,$(RETIRE_TESTS),$(RETIRE_BUILD)/$(t).$(RETIRE_SEED).result)

.PHONY: test-retire

# Icarus 13 cannot parse the named assignment pattern of RzDefaultCfg, so the
# testbench reads a copy of rz_pkg without it (the buffer does not use it).
# SYNTHESIS leaves out the concurrent assertions, which Icarus cannot parse
# either. Verilator checks them in the bank testbench.
$(RETIRE_BUILD)/rz_pkg.sv: $(CURDIR)/rtl/common/rz_pkg.sv $(CURDIR)/dv/l2/retire.mk
	@mkdir -p $(RETIRE_BUILD)
	@sed "/localparam rz_cfg_t RzDefaultCfg = '{/,/};/d" $< > $@

$(RETIRE_BINARIES): $(RETIRE_BUILD)/rz_pkg.sv $(RETIRE_RTL) $(RETIRE_TB) $(CURDIR)/dv/l2/retire.mk
	@mkdir -p $(RETIRE_BUILD)
	@command -v iverilog > /dev/null || { echo "FAIL retire build: iverilog not found"; exit 1; }
	@iverilog -g2012 -DSYNTHESIS -s tb_rz_l2_retire -o $@ $(RETIRE_BUILD)/rz_pkg.sv $(RETIRE_RTL) $(RETIRE_TB) \
	  > $(RETIRE_BUILD)/build.log 2>&1 \
	  || { echo "FAIL retire build (see $(RETIRE_BUILD)/build.log)"; exit 1; }

$(RETIRE_RESULTS): $(RETIRE_BINARIES)

$(RETIRE_BUILD)/%.result: FORCE
	@run=$*; name=$${run%.*}; seed=$${run##*.}; log=$(RETIRE_BUILD)/$$name.log; \
	if vvp -n $(RETIRE_BINARIES) +test=$$name +seed=$$seed > $$log 2>&1 \
	    && grep -q "^PASS retire/$$name seed $$seed$$" $$log; then \
	  grep "^PASS retire/$$name seed $$seed$$" $$log; \
	else \
	  echo "FAIL retire/$$name seed $$seed (see $$log)"; \
	fi > $@

test-retire: $(RETIRE_RESULTS)
	@$(call report,$^)
