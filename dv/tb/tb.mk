# Top-level testbench: make test-top, make latency

TB_ROOT      := $(CURDIR)
TB_BUILD     := $(TB_ROOT)/build/tb
TB_VERILATOR ?= verilator
TB_CC        ?= gcc
TB_REF_SRCS  ?= $(TB_ROOT)/dv/model/rz_ref.c
TB_REGS_INC  ?= $(TB_ROOT)/sw
TB_LIST      ?= $(TB_ROOT)/dv/tb/tests.txt

TB_RTL_DEPS := $(TB_ROOT)/rtl/rz_scc.f $(wildcard $(TB_ROOT)/rtl/*/*.f $(TB_ROOT)/rtl/*/*.sv)
TB_SV_DEPS  := $(wildcard $(TB_ROOT)/dv/tb/*.sv $(TB_ROOT)/dv/tb/*.svh) $(TB_ROOT)/dv/tb/rz_tb.f
TB_VLT_ROOT  = $(shell $(TB_VERILATOR) --getenv VERILATOR_ROOT)
TB_CFLAGS   := -O2 -std=gnu11 -fPIC

# Configurations are <cus>x<banks>, with the detector size for each
TB_DET_2x1  := 64
TB_DET_4x2  := 64
TB_DET_16x8 := 256

# Inlining the 16 L1s into one class makes the C++ several times larger and
# the 16x8 build take over half an hour, so the big build keeps modules apart.
# Its Verilation spent about 180 of its 390 s of CPU in the DFG peephole pass
# on one thread, ahead of the whole C++ compile, so we turn that pass off. The
# C++ comes out about a quarter larger, but it compiles on every core.
TB_VFLAGS_16x8 := -fno-inline -fno-dfg-peephole

# Every build has about two hundred small C++ files, and each file loads a
# precompiled header of over 100 MB before it compiles a few lines. We group
# the files into units of a few MB, which halved the CPU time of the 2x1
# build.
TB_GROUPS_2x1  := 8
TB_GROUPS_4x2  := 12
TB_GROUPS_16x8 := 64

tb_cus   = $(word 1,$(subst x, ,$(1)))
tb_banks = $(word 2,$(subst x, ,$(1)))

TB_CONFIGS ?= 16x8 4x2 2x1
TB_BINARIES := $(foreach c,$(TB_CONFIGS),$(TB_BUILD)/$(c)/Vrz_tb_top)
TB_OBJECTS := $(foreach c,$(TB_CONFIGS),$(TB_BUILD)/$(c)/rz_ref.o $(TB_BUILD)/$(c)/rz_tb_regs.o)
tb_names = $(shell awk -v c=$(1) '!/^\#/ && NF && index("," $$4 ",", "," c ",") { print $$1 }' $(TB_LIST))
tb_results = $(foreach n,$(call tb_names,$(1)),$(TB_BUILD)/$(1)/logs/$(n).result)
TB_RESULTS := $(foreach c,$(TB_CONFIGS),$(call tb_results,$(c)))

.PHONY: test-top latency tb-build
.SECONDARY:

tb-build: $(TB_BINARIES)

$(TB_BUILD)/%/rz_ref.o: $(TB_REF_SRCS)
	@mkdir -p $(dir $@)
	$(TB_CC) $(TB_CFLAGS) -I$(TB_VLT_ROOT)/include/vltstd -I$(TB_ROOT)/dv/model -c $(firstword $(TB_REF_SRCS)) -o $@

$(TB_BUILD)/%/rz_tb_regs.o: $(TB_ROOT)/dv/tb/rz_tb_regs.c $(TB_REGS_INC)/rz_scc_regs.h
	@mkdir -p $(dir $@)
	$(TB_CC) $(TB_CFLAGS) -I$(TB_REGS_INC) -c $< -o $@

$(TB_BUILD)/%/Vrz_tb_top: $(TB_RTL_DEPS) $(TB_SV_DEPS) $(TB_BUILD)/%/rz_ref.o $(TB_BUILD)/%/rz_tb_regs.o
	@rm -f $@
	+@cd $(TB_ROOT) && $(TB_VERILATOR) --binary --timing --assert $(COV_VFLAGS) $(call unit_build,$(VERILATOR_OPT)) \
	  -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps --x-assign unique --x-initial unique \
	  +define+TB_NUM_CU=$(call tb_cus,$*) +define+TB_NUM_BANKS=$(call tb_banks,$*) \
	  +define+TB_DET_ENTRIES=$(TB_DET_$*) $(TB_VFLAGS_$*) --output-groups $(or $(TB_GROUPS_$*),16) \
	  +incdir+dv/tb -f rtl/rz_scc.f -f dv/tb/rz_tb.f --top-module rz_tb_top \
	  --Mdir $(TB_BUILD)/$*/obj -o $(TB_BUILD)/$*/Vrz_tb_top \
	  $(TB_BUILD)/$*/rz_ref.o $(TB_BUILD)/$*/rz_tb_regs.o > $(TB_BUILD)/$*/build.log 2>&1 \
	  || { echo "FAIL tb $* build failed (see $(TB_BUILD)/$*/build.log)"; exit 1; }
	touch $@

$(foreach c,$(TB_CONFIGS),$(eval $(call tb_results,$(c)): $(TB_BUILD)/$(c)/Vrz_tb_top))

# A test marked known in the list reports KNOWN when it fails
$(TB_BUILD)/%.result: FORCE
	@mkdir -p $(@D)
	@cd $(TB_ROOT) && bash dv/tb/run_tests.sh $(TB_LIST) $(TB_BUILD) $(notdir $(patsubst %/logs,%,$(@D))) \
	  $(basename $(@F)) > $@ || true

test-top: $(TB_RESULTS)
	@$(call report,$^); status=$$?; \
	echo "known issues: $$(cat $^ | grep -c '^KNOWN') failed as expected"; exit $$status

latency: $(TB_BUILD)/16x8/Vrz_tb_top
	$(TB_BUILD)/16x8/Vrz_tb_top +test=latency +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	  > $(TB_BUILD)/16x8/latency.log 2>&1; grep -E '^latency l1_miss_l2_hit |TEST' $(TB_BUILD)/16x8/latency.log
