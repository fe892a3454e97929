# Netlist simulation of one small build: make gls-reset, make gls-test

GLS_CU ?= 2
GLS_BANKS ?= 1
GLS_ENTRIES ?= 64
GLS_TEST ?= rand_small_s1
# Parts kept as RTL in the netlist (rz_l1_wcb, rz_l2_data), for the
# Verilator test only
GLS_RTL_PARTS ?=
# A lock file taken by the synthesis of the L2 data array, and a command put
# in front of the Verilator build, such as a memory cap
GLS_BIG_LOCK ?=
GLS_WRAP ?=

GLS_BUILD := $(GLS_CU)x$(GLS_BANKS)x$(GLS_ENTRIES)
GLS_CONFIG := $(GLS_CU)x$(GLS_BANKS)
GLS_PORTS := $(if $(filter 1,$(GLS_BANKS)),1,$(shell echo $$(( $(GLS_BANKS) / 2 ))))
GLS_DIR := $(BUILD)/gls/$(GLS_BUILD)
GLS_NETLIST := $(GLS_DIR)/netlist.v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_MODELS = rtl/common/rz_ram_sp.sv rtl/common/rz_ram_1r1w.sv $(GLS_DIR)/rams.sv
GLS_RTL_rz_l1_wcb := rtl/l1/rz_l1_pkg.sv rtl/l1/rz_l1_wcb.sv dv/gls/rz_gls_wcb.sv
GLS_RTL_rz_l2_data := rtl/l2/rz_l2_pkg.sv rtl/l2/rz_l2_retire.sv rtl/l2/rz_l2_data.sv
GLS_RTL = $(foreach part,$(GLS_RTL_PARTS),$(GLS_RTL_$(part)))

.PHONY: gls-netlist gls-reset gls-test gls-ctrl-reset

gls-netlist: $(GLS_NETLIST)

$(GLS_NETLIST): $(TB_RTL_DEPS) dv/gls/rz_gls_build.sv dv/gls/synth.sh syn/flow.sh syn/memcap.sh
	@mkdir -p $(GLS_DIR)
	@GLS_BIG_LOCK=$(GLS_BIG_LOCK) GLS_RTL_PARTS="$(GLS_RTL_PARTS)" dv/gls/synth.sh $(GLS_CU) $(GLS_BANKS) $(GLS_ENTRIES) $(GLS_DIR) > $(GLS_DIR)/synth.out 2>&1 \
	  || { echo "FAIL gls synthesis (see $(GLS_DIR)/synth.out)"; exit 1; }
	@cat $(GLS_DIR)/cells.txt

# Every control output must be known from reset on, although every flop starts unknown
gls-reset: $(GLS_NETLIST)
	@if [ -s $(GLS_DIR)/rtl_parts.txt ]; then \
	  echo "FAIL gls-reset $(GLS_BUILD): the netlist keeps $$(cat $(GLS_DIR)/rtl_parts.txt) as RTL, which Icarus cannot read"; \
	  exit 1; fi
	@iverilog -g2012 -DSYNTHESIS -DGLS_NUM_CU=$(GLS_CU) -DGLS_NUM_PORTS=$(GLS_PORTS) \
	  -o $(GLS_DIR)/reset.vvp -s rz_gls_reset_tb $(GLS_MODELS) $(GLS_CELLS) \
	  $(GLS_NETLIST) dv/gls/rz_gls_reset_tb.sv > $(GLS_DIR)/reset_build.log 2>&1 \
	  || { echo "FAIL gls-reset build (see $(GLS_DIR)/reset_build.log)"; exit 1; }
	@vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1; \
	  grep -E '^ERROR' $(GLS_DIR)/reset.log | head -5; \
	  grep -q '^GLS RESET PASSED' $(GLS_DIR)/reset.log \
	  && echo "PASS gls-reset $(GLS_BUILD) ($$(grep -o '[0-9]* checks' $(GLS_DIR)/reset.log))" \
	  || { echo "FAIL gls-reset $(GLS_BUILD) (see $(GLS_DIR)/reset.log)"; exit 1; }

# The testbench sees the netlist through dv/gls/rz_gls_scc.sv in place of rz_scc
$(GLS_DIR)/tb/$(GLS_CONFIG)/Vrz_tb_top: $(GLS_NETLIST) $(TB_SV_DEPS) dv/gls/rz_gls_scc.sv \
    $(TB_BUILD)/$(GLS_CONFIG)/rz_ref.o $(TB_BUILD)/$(GLS_CONFIG)/rz_tb_regs.o
	@mkdir -p $(@D)
	+@$(GLS_WRAP) $(TB_VERILATOR) --binary --timing --assert $(VERILATOR_BUILD) \
	  -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN --timescale 1ns/1ps --x-assign unique --x-initial unique \
	  +define+TB_NUM_CU=$(GLS_CU) +define+TB_NUM_BANKS=$(GLS_BANKS) +define+TB_DET_ENTRIES=$(GLS_ENTRIES) \
	  --output-groups 16 +incdir+dv/tb rtl/common/rz_pkg.sv $(GLS_RTL) $(GLS_MODELS) $(GLS_CELLS) \
	  $(GLS_NETLIST) dv/gls/rz_gls_scc.sv -f dv/tb/rz_tb.f --top-module rz_tb_top \
	  --Mdir $(@D)/obj -o $@ $(TB_BUILD)/$(GLS_CONFIG)/rz_ref.o $(TB_BUILD)/$(GLS_CONFIG)/rz_tb_regs.o \
	  > $(@D)/build.log 2>&1 || { echo "FAIL gls-test build (see $(@D)/build.log)"; exit 1; }

gls-test: $(GLS_DIR)/tb/$(GLS_CONFIG)/Vrz_tb_top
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
