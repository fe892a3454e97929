# Layout of single units with the stock OpenROAD flow on ASAP7

PNR_DIR := $(BUILD)/pnr
# Every module of the design in runs of at most about 60,000 cells, in the
# order they are taken (doc/layout.rst gives the reasons)
PNR_RUNS ?= rz_ctrl rz_l2_walk_turn \
  rz_l1_drain rz_l1_sequencer rz_l2_rsp_port rz_l2_walk rz_reset_sync \
  rz_l1_fill rz_xbar_2x1 rz_mem_port \
  rz_l2_decide rz_l1_respond rz_l2_req_input rz_scope_detector_4x2x64 \
  rz_l2_row_stage rz_l2_tag_stage rz_l2_wb_queue rz_l2_exec_stage \
  rz_xbar_rsp_cu rz_l1_front rz_l2_rsp_queue rz_l1_array rz_l1_wcb \
  rz_l2_tags rz_l2_mshr rz_l1_miss rz_l2_data rz_l1_issue
PNR_CORES ?= 3
# A command put in front of each flow run, such as a memory cap
PNR_WRAP ?=

# A run is named after its unit unless PNR_UNIT_<run> says otherwise.
# PNR_PARAMS_<run> holds top-level parameters as name value pairs, and
# PNR_SOURCES_<run> a wrapper that the run needs on top of rtl/rz_scc.f.
pnr_unit = $(or $(PNR_UNIT_$(1)),$(1))
pnr_budget = $(or $(PNR_BUDGET_$(1)),$(call pnr_unit,$(1)))
pnr_sources = $(PNR_SOURCES) $(addprefix $(CURDIR)/,$(PNR_SOURCES_$(1)))
pnr_utilization = $(or $(PNR_UTILIZATION_$(1)),40)
pnr_density = $(or $(PNR_DENSITY_$(1)),0.60)

# Units at a reduced size, through the lint wrappers with integer parameters
PNR_UNIT_rz_xbar_2x1 := rz_xbar_build
PNR_SOURCES_rz_xbar_2x1 := dv/xbar/rz_xbar_build.sv
PNR_PARAMS_rz_xbar_2x1 := NumCu 2 NumBanks 1 XbarDepth 1
PNR_BUDGET_rz_xbar_2x1 := rz_xbar
PNR_UNIT_rz_scope_detector_4x2x64 := rz_det_build
PNR_SOURCES_rz_scope_detector_4x2x64 := dv/det/rz_det_build.sv
PNR_PARAMS_rz_scope_detector_4x2x64 := NumCu 4 NumBanks 2 DetEntries 64 SyncSlots 2

# Parts with wide ports or tall RAMs are laid out below the default
# utilization, so that the die edge holds every pin at two tracks apart on
# M4 and M5 (about ten pins per um) and the die holds the RAM macros.
PNR_UTILIZATION_rz_reset_sync := 1
PNR_UTILIZATION_rz_l1_drain := 20
PNR_UTILIZATION_rz_l1_sequencer := 8
PNR_UTILIZATION_rz_l1_fill := 7
PNR_UTILIZATION_rz_l1_respond := 8
PNR_UTILIZATION_rz_l1_front := 3
PNR_UTILIZATION_rz_l1_array := 35
PNR_UTILIZATION_rz_l1_wcb := 4
PNR_UTILIZATION_rz_l1_miss := 12
PNR_UTILIZATION_rz_l1_issue := 2
PNR_UTILIZATION_rz_l2_rsp_port := 20
PNR_UTILIZATION_rz_l2_walk := 20
PNR_UTILIZATION_rz_l2_decide := 10
PNR_UTILIZATION_rz_l2_row_stage := 5
PNR_UTILIZATION_rz_l2_tag_stage := 7
PNR_UTILIZATION_rz_l2_exec_stage := 8
PNR_UTILIZATION_rz_l2_tags := 22
PNR_UTILIZATION_rz_xbar_2x1 := 30
PNR_UTILIZATION_rz_xbar_rsp_cu := 17
PNR_UTILIZATION_rz_mem_port := 35

# The fill buffer's RAM takes its data straight from the part's ports and
# gives it straight to them. With a buffer on every port, about 2,000 nets
# ran from the die edge around the macro to their buffers and back, and
# global routing failed with congestion beside the macro's pins.
PNR_DONT_BUFFER_PORTS_rz_l1_fill := 1

# The L1's data RAM is wired to the array's ports in the same way, so the
# array is laid out without port buffers too.
PNR_DONT_BUFFER_PORTS_rz_l1_array := 1

PNR_SOURCES := $(shell $(CURDIR)/syn/pnr/sources.sh $(TOP_F))

# The flow gets a clean environment, because the flags of this make and its
# job server must not reach it, and a short TMPDIR, because ABC hangs on a
# long one.
pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=xterm $(PNR_WRAP) \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	WORK_HOME=$(PNR_DIR)/$(1) \
	NUM_CORES=$(PNR_CORES) \
	PNR_ROOT=$(CURDIR) \
	PNR_RUN=$(1) \
	PNR_UNIT=$(call pnr_unit,$(1)) \
	PNR_PARAMS="$(PNR_PARAMS_$(1))" \
	PNR_HIERARCHICAL=$(or $(PNR_HIERARCHICAL_$(1)),0) \
	PNR_DONT_BUFFER_PORTS=$(or $(PNR_DONT_BUFFER_PORTS_$(1)),0) \
	PNR_UTILIZATION=$(call pnr_utilization,$(1)) \
	PNR_DENSITY=$(call pnr_density,$(1)) \
	PNR_BUDGET_UNIT=$(call pnr_budget,$(1)) \
	PNR_SOURCES="$(call pnr_sources,$(1))" \
	PNR_RAM_DIR=$(PNR_DIR)/$(1)/rams

.PHONY: pnr pnr-report

# Runs go one after the other, because each takes several GB
pnr:
	@status=0; \
	for run in $(PNR_RUNS); do \
	  $(MAKE) --no-print-directory -j1 pnr-$$run || status=1; \
	done; \
	$(CURDIR)/syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS) || status=1; \
	exit $$status

pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $* started $$(date -u +%H:%M)"
	@$(CURDIR)/syn/pnr/rams.py $(PNR_DIR)/$*/rams $(call pnr_unit,$*) "$(PNR_PARAMS_$*)" \
	  $(call pnr_sources,$*) > $(PNR_DIR)/$*/rams.log 2>&1 || \
	  { echo "pnr $* RAM views failed (see $(PNR_DIR)/$*/rams.log)"; exit 1; }
	@cd $(PNR_DIR)/$* && $(call pnr_flow,$*) finish >> $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { echo "pnr $* failed (see $(PNR_DIR)/$*/flow.log)"; exit 1; }
	@cd $(PNR_DIR)/$* && $(call pnr_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	  RUN_LOG_NAME_STEM=signoff run > $(PNR_DIR)/$*/signoff.log 2>&1 || \
	  { echo "pnr $* signoff failed (see $(PNR_DIR)/$*/signoff.log)"; exit 1; }
	@echo "pnr $* finished $$(date -u +%H:%M)"

pnr-report:
	@$(CURDIR)/syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS)

# Netlist simulation
-include dv/gls/gls.mk
