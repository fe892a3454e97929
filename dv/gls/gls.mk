# Netlist simulation of one small build: make gls-reset, make gls-test

GLS_CU ?= 2
GLS_BANKS ?= 1
GLS_ENTRIES ?= 64
GLS_TEST ?= latency
# A lock file that the synthesis of the L2 data array waits for, and the
# command put in front of the simulator builds and Icarus runs: a memory cap
# and a high OOM score, so that the kernel stops them before a layout run
GLS_BIG_LOCK ?=
GLS_WRAP ?= choom -n 1000 -- $(CURDIR)/syn/memcap.sh 12

GLS_BUILD := $(GLS_CU)x$(GLS_BANKS)x$(GLS_ENTRIES)
GLS_CONFIG := $(GLS_CU)x$(GLS_BANKS)
GLS_PORTS := $(if $(filter 1,$(GLS_BANKS)),1,$(shell echo $$(( $(GLS_BANKS) / 2 ))))
GLS_DIR := $(BUILD)/gls/$(GLS_BUILD)
GLS_NETLIST := $(GLS_DIR)/netlist.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_MODELS = dv/gls/rz_gls_rams.v $(GLS_DIR)/rams.v

.PHONY: gls-netlist gls-reset gls-reset-x gls-test gls-test-run gls-ctrl-reset

gls-netlist: $(GLS_NETLIST)

$(GLS_NETLIST): $(TB_RTL_DEPS) dv/gls/rz_gls_build.sv dv/gls/synth.sh syn/flow.sh syn/memcap.sh
	@mkdir -p $(GLS_DIR)
	@GLS_BIG_LOCK=$(GLS_BIG_LOCK) dv/gls/synth.sh $(GLS_CU) $(GLS_BANKS) $(GLS_ENTRIES) $(GLS_DIR) > $(GLS_DIR)/synth.out 2>&1 \
	  || { echo "FAIL gls synthesis (see $(GLS_DIR)/synth.out)"; exit 1; }
	@cat $(GLS_DIR)/cells.txt

# Every control output must be known from reset on, although every flop starts unknown
gls-reset: $(GLS_NETLIST)
	@$(GLS_WRAP) iverilog -g2012 -gno-specify -DGLS_NUM_CU=$(GLS_CU) -DGLS_NUM_PORTS=$(GLS_PORTS) \
	  -o $(GLS_DIR)/reset.vvp -s rz_gls_reset_tb $(GLS_MODELS) $(GLS_CELLS) \
	  $(GLS_NETLIST) dv/gls/rz_gls_reset_tb.sv > $(GLS_DIR)/reset_build.log 2>&1 \
	  || { echo "FAIL gls-reset build (see $(GLS_DIR)/reset_build.log)"; exit 1; }
	@$(GLS_WRAP) vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1; \
	  grep -E '^ERROR' $(GLS_DIR)/reset.log | head -5; \
	  grep -q '^GLS RESET PASSED' $(GLS_DIR)/reset.log \
	  && echo "PASS gls-reset $(GLS_BUILD) ($$(grep -o '[0-9]* checks' $(GLS_DIR)/reset.log))" \
	  || { echo "FAIL gls-reset $(GLS_BUILD) (see $(GLS_DIR)/reset.log)"; exit 1; }

# A copy of the bench with irq_o forced to X must fail, which shows that the
# check sees an X
gls-reset-x: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)/reset_x
	@sed 's/^  always #5 clk = !clk;/&\n  initial force irq = 1'"'"'bx;/' dv/gls/rz_gls_reset_tb.sv > $(GLS_DIR)/reset_x/rz_gls_reset_tb.sv
	@grep -q 'force irq' $(GLS_DIR)/reset_x/rz_gls_reset_tb.sv || { echo "FAIL gls-reset-x: no force in the copy"; exit 1; }
	@$(GLS_WRAP) iverilog -g2012 -gno-specify -DGLS_NUM_CU=$(GLS_CU) -DGLS_NUM_PORTS=$(GLS_PORTS) \
	  -o $(GLS_DIR)/reset_x/reset.vvp -s rz_gls_reset_tb $(GLS_MODELS) $(GLS_CELLS) \
	  $(GLS_NETLIST) $(GLS_DIR)/reset_x/rz_gls_reset_tb.sv > $(GLS_DIR)/reset_x/build.log 2>&1 \
	  || { echo "FAIL gls-reset-x build (see $(GLS_DIR)/reset_x/build.log)"; exit 1; }
	@$(GLS_WRAP) vvp -n $(GLS_DIR)/reset_x/reset.vvp > $(GLS_DIR)/reset_x/reset.log 2>&1; \
	  grep -E '^ERROR' $(GLS_DIR)/reset_x/reset.log | head -2; \
	  grep -q '^GLS RESET FAILED' $(GLS_DIR)/reset_x/reset.log \
	  && echo "PASS gls-reset-x $(GLS_BUILD): the forced X was reported ($$(grep -o '[0-9]* of [0-9]* checks' $(GLS_DIR)/reset_x/reset.log))" \
	  || { echo "FAIL gls-reset-x $(GLS_BUILD): the forced X was not reported (see $(GLS_DIR)/reset_x/reset.log)"; exit 1; }

# Verilator cannot take the whole netlist in one run under 12 GB, so each
# part becomes a library of its own (--lib-create), as --hierarchical would
# do, and the testbench is built around the glue and the parts' wrappers.
# The cells are the Liberty functions written by Yosys.
GLS_PARTS = $(shell awk '{ print $$1 }' $(GLS_DIR)/parts.txt 2>/dev/null)
GLS_LIB_DIR = $(GLS_DIR)/lib
GLS_TB_DIR = $(GLS_DIR)/tb/$(GLS_CONFIG)

$(GLS_LIB_DIR)/%/done: $(GLS_NETLIST) dv/gls/rz_gls_rams.v
	@rm -rf $(@D); mkdir -p $(@D)
	@$(GLS_WRAP) $(TB_VERILATOR) --cc --build --build-jobs 1 $(VERILATOR_BUILD) \
	  -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
	  --lib-create $* --top-module $* --Mdir $(@D) $(GLS_MODELS) $(GLS_DIR)/cell_functions.v \
	  $(GLS_DIR)/part_$*.v > $(@D)/build.log 2>&1 \
	  || { echo "FAIL gls-test build of $* (see $(@D)/build.log)"; exit 1; }
	@touch $@

$(GLS_TB_DIR)/Vrz_tb_top: $(foreach part,$(GLS_PARTS),$(GLS_LIB_DIR)/$(part)/done) $(TB_SV_DEPS) \
    dv/gls/rz_gls_scc.sv $(TB_BUILD)/$(GLS_CONFIG)/rz_ref.o $(TB_BUILD)/$(GLS_CONFIG)/rz_tb_regs.o
	@mkdir -p $(@D)
	+@$(GLS_WRAP) $(TB_VERILATOR) --binary --timing --assert $(VERILATOR_BUILD) \
	  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --x-assign unique --x-initial unique \
	  +define+TB_NUM_CU=$(GLS_CU) +define+TB_NUM_BANKS=$(GLS_BANKS) +define+TB_DET_ENTRIES=$(GLS_ENTRIES) \
	  --output-groups 8 +incdir+dv/tb rtl/common/rz_pkg.sv $(GLS_MODELS) $(GLS_DIR)/cell_functions.v \
	  $(foreach part,$(GLS_PARTS),$(GLS_LIB_DIR)/$(part)/$(part).sv) $(GLS_DIR)/glue.v \
	  dv/gls/rz_gls_scc.sv -f dv/tb/rz_tb.f --top-module rz_tb_top --Mdir $(@D)/obj -o $@ \
	  $(TB_BUILD)/$(GLS_CONFIG)/rz_ref.o $(TB_BUILD)/$(GLS_CONFIG)/rz_tb_regs.o \
	  $(foreach part,$(GLS_PARTS),$(GLS_LIB_DIR)/$(part)/lib$(part).a) \
	  > $(@D)/build.log 2>&1 || { echo "FAIL gls-test build (see $(@D)/build.log)"; exit 1; }

# The list of parts comes from the netlist build, so it is read in a second make
gls-test: $(GLS_NETLIST)
	+@$(MAKE) --no-print-directory gls-test-run

gls-test-run: $(GLS_TB_DIR)/Vrz_tb_top
	@bash dv/tb/run_tests.sh $(TB_LIST) $(GLS_DIR)/tb $(GLS_CONFIG) $(GLS_TEST)

# The same check on the routed rz_ctrl of make pnr, with every output
GLS_CTRL_NETLIST ?= $(BUILD)/pnr/rz_ctrl/results/asap7/rz_ctrl/base/6_final.v

gls-ctrl-reset:
	@test -s $(GLS_CTRL_NETLIST) || { echo "FAIL gls-ctrl-reset: no $(GLS_CTRL_NETLIST) (run make pnr-rz_ctrl)"; exit 1; }
	@mkdir -p $(BUILD)/gls/ctrl
	@iverilog -g2012 -o $(BUILD)/gls/ctrl/reset.vvp -s rz_gls_ctrl_reset_tb $(GLS_CELLS) \
	  $(GLS_CTRL_NETLIST) dv/gls/rz_gls_ctrl_reset_tb.sv > $(BUILD)/gls/ctrl/reset_build.log 2>&1 \
	  || { echo "FAIL gls-ctrl-reset build (see $(BUILD)/gls/ctrl/reset_build.log)"; exit 1; }
	@vvp -n $(BUILD)/gls/ctrl/reset.vvp > $(BUILD)/gls/ctrl/reset.log 2>&1; \
	  grep -E '^ERROR' $(BUILD)/gls/ctrl/reset.log | head -5; \
	  grep -q '^GLS RESET PASSED' $(BUILD)/gls/ctrl/reset.log \
	  && echo "PASS gls-ctrl-reset ($$(grep -o '[0-9]* checks' $(BUILD)/gls/ctrl/reset.log))" \
	  || { echo "FAIL gls-ctrl-reset (see $(BUILD)/gls/ctrl/reset.log)"; exit 1; }
