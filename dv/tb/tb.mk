# Top-level testbench: make test-top, make latency

TB_ROOT      := $(CURDIR)
TB_BUILD     := $(TB_ROOT)/build/tb
TB_VERILATOR ?= verilator
TB_CC        ?= gcc
TB_JOBS      ?= 2
TB_REF_SRCS  ?= $(TB_ROOT)/dv/model/rz_ref.c
TB_REGS_INC  ?= $(TB_ROOT)/sw
TB_LIST      ?= $(TB_ROOT)/dv/tb/tests.txt

TB_RTL_DEPS := $(TB_ROOT)/rtl/rz_scc.f $(wildcard $(TB_ROOT)/rtl/*/*.f $(TB_ROOT)/rtl/*/*.sv)
TB_SV_DEPS  := $(wildcard $(TB_ROOT)/dv/tb/*.sv $(TB_ROOT)/dv/tb/*.svh) $(TB_ROOT)/dv/tb/rz_tb.f
TB_VLT_ROOT  = $(shell $(TB_VERILATOR) --getenv VERILATOR_ROOT)
TB_CFLAGS   := -O2 -std=gnu11 -fPIC

# Configurations are <cus>x<banks>, with the detector size for each
TB_DET_2x1  := 64
TB_DET_4x2  := 128
TB_DET_16x8 := 256

# Inlining the 16 L1s into one class makes the C++ several times larger and
# the 16x8 build take over half an hour, so the big build keeps modules apart
TB_VFLAGS_16x8 := -fno-inline

tb_cus   = $(word 1,$(subst x, ,$(1)))
tb_banks = $(word 2,$(subst x, ,$(1)))

.PHONY: test-top latency tb-build
.SECONDARY:

tb-build: $(TB_BUILD)/2x1/Vrz_tb_top $(TB_BUILD)/4x2/Vrz_tb_top $(TB_BUILD)/16x8/Vrz_tb_top

$(TB_BUILD)/%/rz_ref.o: $(TB_REF_SRCS)
	@mkdir -p $(dir $@)
	$(TB_CC) $(TB_CFLAGS) -I$(TB_VLT_ROOT)/include/vltstd -I$(TB_ROOT)/dv/model -c $(firstword $(TB_REF_SRCS)) -o $@

$(TB_BUILD)/%/rz_tb_regs.o: $(TB_ROOT)/dv/tb/rz_tb_regs.c $(TB_REGS_INC)/rz_scc_regs.h
	@mkdir -p $(dir $@)
	$(TB_CC) $(TB_CFLAGS) -I$(TB_REGS_INC) -c $< -o $@

$(TB_BUILD)/%/Vrz_tb_top: $(TB_RTL_DEPS) $(TB_SV_DEPS) $(TB_BUILD)/%/rz_ref.o $(TB_BUILD)/%/rz_tb_regs.o
	cd $(TB_ROOT) && $(TB_VERILATOR) --binary --timing --assert -j $(TB_JOBS) \
	  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --x-assign unique --x-initial unique \
	  +define+TB_NUM_CU=$(call tb_cus,$*) +define+TB_NUM_BANKS=$(call tb_banks,$*) \
	  +define+TB_DET_ENTRIES=$(TB_DET_$*) $(TB_VFLAGS_$*) \
	  +incdir+dv/tb -f rtl/rz_scc.f -f dv/tb/rz_tb.f --top-module rz_tb_top \
	  --Mdir $(TB_BUILD)/$*/obj -o $(TB_BUILD)/$*/Vrz_tb_top \
	  $(TB_BUILD)/$*/rz_ref.o $(TB_BUILD)/$*/rz_tb_regs.o > $(TB_BUILD)/$*/build.log 2>&1 \
	  || (tail -40 $(TB_BUILD)/$*/build.log; exit 1)
	touch $@

test-top: $(TB_BUILD)/2x1/Vrz_tb_top $(TB_BUILD)/4x2/Vrz_tb_top $(TB_BUILD)/16x8/Vrz_tb_top
	cd $(TB_ROOT) && bash dv/tb/run_tests.sh $(TB_LIST) $(TB_BUILD) 2x1 4x2 16x8

latency: $(TB_BUILD)/16x8/Vrz_tb_top
	$(TB_BUILD)/16x8/Vrz_tb_top +test=latency +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	  > $(TB_BUILD)/16x8/latency.log 2>&1; grep -E '^latency l1_miss_l2_hit |TEST' $(TB_BUILD)/16x8/latency.log
