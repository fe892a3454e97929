# rz_l2_bank unit testbench and lint

L2_BUILD := $(CURDIR)/build/l2
L2_COMMON := $(addprefix $(CURDIR)/,rtl/common/rz_pkg.sv rtl/common/rz_fifo.sv \
  rtl/common/rz_rr_arb.sv rtl/common/rz_ram_sp.sv rtl/common/rz_ram_1r1w.sv \
  rtl/common/rz_plru_tree.sv)
L2_RTL := $(L2_COMMON) $(addprefix $(CURDIR)/,$(shell cat $(CURDIR)/rtl/det/rz_det.f) \
  $(shell cat $(CURDIR)/rtl/l2/rz_l2.f))
L2_TB := $(CURDIR)/dv/l2/tb_rz_l2_bank.sv
L2_TB += $(CURDIR)/dv/formal/rz_l2_mshr_props.sv $(CURDIR)/dv/formal/rz_l2_tags_props.sv
L2_SEED ?= 1
L2_TESTS := smoke amo_store dr3 dr14 dr15 dr10 mshr_full mshr_idle mshr_owed atomic_rate latency throughput random \
  random_errors reset walk_flush walk_inval walk_dr17 sys_atomic walk_race walk_starve sys_starve \
  merge_read merge_join merge_error merge_retire merge_many walk_maint plru_reuse walk_way_reuse retire_forward \
  miss_stream fill_reset install_room beat_join drain_wait install_atomic rsp_pool buffer_retry \
  credit_race drain_cmd_wait sys_atomic_wb_room
# The testbench runs at the default crossbar depth of one. A second binary at
# depth two runs the tests where a credit can come back while another is out.
L2_TESTS_DEPTH2 ?= smoke random rsp_pool atomic_rate throughput credit_race drain_cmd_wait \
  buffer_retry walk_race
# Lint builds, CUs x banks. The bank index is a port of the lint wrapper.
L2_LINT_BUILDS := 16x8 4x2 2x1

L2_BINARIES := $(L2_BUILD)/Vtb_rz_l2_bank $(L2_BUILD)/depth2/Vtb_rz_l2_bank
L2_RESULTS := $(foreach t,$(L2_TESTS),$(L2_BUILD)/$(t).$(L2_SEED).result) \
  $(foreach t,$(filter $(L2_TESTS),$(L2_TESTS_DEPTH2)),$(L2_BUILD)/depth2/$(t).$(L2_SEED).result)

.PHONY: test-l2 lint-l2

# With every test in a coroutine of its own, the bank testbench compiles in
# about 110 s of CPU at -O0 against 220 s at -O1, and its tests take 16 s in
# all at -O0, so -O0 costs less in the end.
L2_VERILATOR_OPT ?= -O0

$(L2_BUILD)/Vtb_rz_l2_bank: $(L2_RTL) $(L2_TB) $(CURDIR)/dv/l2/l2.mk
	@mkdir -p $(L2_BUILD)
	+@verilator --binary --timing --assert $(COV_VFLAGS) $(call unit_build,$(L2_VERILATOR_OPT)) \
	  -Wno-fatal -Wno-lint -Wno-style \
	  --top-module tb_rz_l2_bank --Mdir $(L2_BUILD)/obj -o $(L2_BUILD)/Vtb_rz_l2_bank \
	  $(call relative,$(L2_RTL) $(L2_TB)) > $(L2_BUILD)/build.log 2>&1 \
	  || { echo "FAIL l2 build (see $(L2_BUILD)/build.log)"; exit 1; }

$(L2_BUILD)/depth2/Vtb_rz_l2_bank: $(L2_RTL) $(L2_TB) $(CURDIR)/dv/l2/l2.mk
	@mkdir -p $(L2_BUILD)/depth2
	+@verilator --binary --timing --assert $(COV_VFLAGS) $(call unit_build,$(L2_VERILATOR_OPT)) \
	  -Wno-fatal -Wno-lint -Wno-style -GXbarDepth=2 \
	  --top-module tb_rz_l2_bank --Mdir $(L2_BUILD)/depth2/obj -o $(L2_BUILD)/depth2/Vtb_rz_l2_bank \
	  $(call relative,$(L2_RTL) $(L2_TB)) > $(L2_BUILD)/depth2/build.log 2>&1 \
	  || { echo "FAIL l2 depth 2 build (see $(L2_BUILD)/depth2/build.log)"; exit 1; }

$(L2_BINARIES): $(CURDIR)/dv/l2/tb_rz_l2_bank_wb_atomic.svh $(CURDIR)/dv/l2/tb_rz_l2_bank_trace.svh
$(filter-out $(L2_BUILD)/depth2/%,$(L2_RESULTS)): $(L2_BUILD)/Vtb_rz_l2_bank
$(filter $(L2_BUILD)/depth2/%,$(L2_RESULTS)): $(L2_BUILD)/depth2/Vtb_rz_l2_bank

$(L2_BUILD)/%.result: FORCE
	@sub=$$(dirname $*); run=$$(basename $*); name=$${run%.*}; seed=$${run##*.}; \
	dir=$(L2_BUILD)/$$sub; log=$$dir/$$name.log; \
	label=$$name; [ "$$sub" = . ] || label=$$sub/$$name; \
	if $$dir/Vtb_rz_l2_bank +test=$$name +verilator+rand+reset+2 \
	    +verilator+seed+$$seed > $$log 2>&1 && grep -q "^PASS l2/$$name$$" $$log; then \
	  echo "PASS l2/$$label"; \
	else \
	  echo "FAIL l2/$$label (see $$log)"; \
	fi > $@

test-l2: $(L2_RESULTS)
	@$(call report,$^)

lint-l2:
	@set -e; for b in $(L2_LINT_BUILDS); do \
	  IFS=x read cu bk <<< "$$b"; \
	  verilator --lint-only -Wall $(CURDIR)/dv/l2/l2_lint.vlt $(L2_RTL) $(CURDIR)/dv/l2/rz_l2_bank_build.sv \
	    --top-module rz_l2_bank_build -GNumCu=$$cu -GNumBanks=$$bk; \
	  slang -q $(L2_RTL) $(CURDIR)/dv/l2/rz_l2_bank_build.sv --top rz_l2_bank_build \
	    -G NumCu=$$cu -G NumBanks=$$bk; \
	  echo "PASS lint l2 $$b"; \
	done

# Port traces of every bank test on two revisions (or tree directories),
# compared cycle by cycle
TRACE_BASE ?= main
TRACE_BRANCH ?= HEAD

.PHONY: trace-l2
trace-l2:
	@python3 $(CURDIR)/dv/l2/trace_compare.py l2 $(TRACE_BASE) $(TRACE_BRANCH) --jobs $(JOBS)
