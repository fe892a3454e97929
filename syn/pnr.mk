# Layout of single units with the stock OpenROAD flow on ASAP7

PNR_DIR := $(BUILD)/pnr
# Every module of the design in runs of at most about 60,000 cells. The
# longest runs come first, so that they overlap when runs go in parallel
# (doc/layout.rst gives the plan).
PNR_RUNS ?= rz_l2_data rz_l1_issue rz_l1_miss rz_l2_mshr rz_l2_tags \
  rz_mem_port rz_l1_wcb rz_l1_array rz_l2_rsp_queue rz_xbar_2x1 \
  rz_xbar_rsp_cu rz_l2_exec_stage rz_l1_front rz_l2_wb_queue \
  rz_scope_detector_4x2x64 rz_l2_tag_stage rz_l2_row_stage \
  rz_l2_req_input rz_l1_respond rz_l2_decide rz_ctrl rz_l1_sequencer \
  rz_l2_walk rz_l2_rsp_port rz_l1_fill rz_l2_walk_turn rz_l1_drain \
  rz_reset_sync
# Threads of each flow step and memory cap of a run in GB
PNR_CORES ?= 2
PNR_MEM ?= 7
# A command put in front of each flow run, by default the run's memory cap
PNR_WRAP ?=

# A run is named after its unit unless PNR_UNIT_<run> says otherwise.
# PNR_PARAMS_<run> holds top-level parameters as name value pairs, and
# PNR_SOURCES_<run> a wrapper that the run needs on top of rtl/rz_scc.f.
pnr_unit = $(or $(PNR_UNIT_$(1)),$(1))
pnr_budget = $(or $(PNR_BUDGET_$(1)),$(call pnr_unit,$(1)))
pnr_sources = $(PNR_SOURCES) $(addprefix $(CURDIR)/,$(PNR_SOURCES_$(1)))
pnr_utilization = $(or $(PNR_UTILIZATION_$(1)),40)
pnr_density = $(or $(PNR_DENSITY_$(1)),0.60)
pnr_pins_h = $(or $(PNR_PINS_H_$(1)),M4)
pnr_pins_v = $(or $(PNR_PINS_V_$(1)),M5)
pnr_mem = $(or $(PNR_MEM_$(1)),$(PNR_MEM))
pnr_route_cores = $(or $(PNR_ROUTE_CORES_$(1)),$(PNR_CORES))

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
PNR_UTILIZATION_rz_l2_row_stage := 15
PNR_UTILIZATION_rz_l2_tag_stage := 20
PNR_UTILIZATION_rz_l2_exec_stage := 24
PNR_UTILIZATION_rz_l2_tags := 22
PNR_UTILIZATION_rz_xbar_2x1 := 50
PNR_UTILIZATION_rz_xbar_rsp_cu := 45
PNR_UTILIZATION_rz_mem_port := 35

# The fill buffer's RAM takes its data straight from the part's ports and
# gives it straight to them. With a buffer on every port, about 2,000 nets
# ran from the die edge around the macro to their buffers and back, and
# global routing failed with congestion beside the macro's pins.
PNR_DONT_BUFFER_PORTS_rz_l1_fill := 1

# The L1's data RAM is wired to the array's ports in the same way, so the
# array is laid out without port buffers too.
PNR_DONT_BUFFER_PORTS_rz_l1_array := 1

# The decision part is logic from its inputs to its outputs and misses the
# port rule by over 300 ps at WC. Its repair after CTS stays at the same
# slack for thousands of iterations, so we stop it after a few hundred.
PNR_REPAIR_ITERATIONS_rz_l2_decide := 300

# The detailed router's memory grows with the wire, and a die sized for
# the CU row's pins on two layers gave it 290 mm and over 7 GB (the crossbar
# at 2x1, 208 mm and over 10 GB). These parts put their pins on four layers
# instead, so that the die can be a third of the size or less.
PNR_PINS_H_rz_xbar_rsp_cu := M4 M6
PNR_PINS_V_rz_xbar_rsp_cu := M5 M7
PNR_PINS_H_rz_xbar_2x1 := M4 M6
PNR_PINS_V_rz_xbar_2x1 := M5 M7
PNR_PINS_H_rz_l2_row_stage := M4 M6
PNR_PINS_V_rz_l2_row_stage := M5 M7
PNR_PINS_H_rz_l2_tag_stage := M4 M6
PNR_PINS_V_rz_l2_tag_stage := M5 M7
PNR_PINS_H_rz_l2_exec_stage := M4 M6
PNR_PINS_V_rz_l2_exec_stage := M5 M7

# Detailed routing takes the most memory of any step, and it grows with the
# wire. The crossbar runs, the memory port and the bank's row stage went
# over 7 GB in it (the crossbar at 2x1 over 10 GB), and the bank's larger
# parts are expected to, so they get a larger cap and take the big-run lock
# below, one at a time.
PNR_MEM_rz_xbar_2x1 := 14
PNR_MEM_rz_xbar_rsp_cu := 14
PNR_MEM_rz_mem_port := 14
PNR_MEM_rz_l2_row_stage := 14
PNR_MEM_rz_l2_exec_stage := 14
PNR_MEM_rz_l2_data := 14
PNR_MEM_rz_l2_mshr := 14
PNR_MEM_rz_l2_tags := 14
PNR_MEM_rz_l2_rsp_queue := 14

# A run above PNR_MEM waits for the lock, so that two of them never add up
# to more than the machine has. The job count leaves room for one such run
# beside runs at PNR_MEM, and one run per PNR_CORES cores.
PNR_BIG_LOCK ?= $(PNR_DIR)/big.lock
PNR_BIG_MEM := $(shell printf '%s\n' $(PNR_MEM) $(foreach run,$(PNR_RUNS),$(call pnr_mem,$(run))) | sort -n | tail -1)
ifndef PNR_JOBS
PNR_JOBS := $(shell awk -v cores=$$(nproc) -v threads=$(PNR_CORES) -v cap=$(PNR_MEM) -v big=$(PNR_BIG_MEM) \
  '/^MemAvailable:/ { jobs = 1 + int(($$2 / 1048576 - big) / cap); \
  if (int(cores / threads) < jobs) jobs = int(cores / threads); \
  print (jobs < 1 ? 1 : jobs) }' /proc/meminfo)
endif
pnr_wrap = $(or $(PNR_WRAP),$(if $(PNR_MEM_$(1)),flock $(PNR_BIG_LOCK)) $(CURDIR)/syn/memcap.sh $(call pnr_mem,$(1)))

# The router's memory also grows with its threads in some parts. The L1's
# response part went over 7 GB with three threads and peaked at 5.8 GB with
# one, so these parts route with one thread (PNR_ROUTE_CORES_<run>).
PNR_ROUTE_CORES_rz_l1_respond := 1

PNR_SOURCES := $(shell $(CURDIR)/syn/pnr/sources.sh $(TOP_F))

# The flow gets a clean environment, because the flags of this make and its
# job server must not reach it, and a short TMPDIR, because ABC hangs on a
# long one.
pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=xterm $(call pnr_wrap,$(1)) \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	WORK_HOME=$(PNR_DIR)/$(1) \
	NUM_CORES=$(or $(2),$(PNR_CORES)) \
	PNR_ROOT=$(CURDIR) \
	PNR_RUN=$(1) \
	PNR_UNIT=$(call pnr_unit,$(1)) \
	PNR_PARAMS="$(PNR_PARAMS_$(1))" \
	PNR_HIERARCHICAL=$(or $(PNR_HIERARCHICAL_$(1)),0) \
	PNR_DONT_BUFFER_PORTS=$(or $(PNR_DONT_BUFFER_PORTS_$(1)),0) \
	PNR_UTILIZATION=$(call pnr_utilization,$(1)) \
	PNR_DENSITY=$(call pnr_density,$(1)) \
	PNR_PINS_H="$(call pnr_pins_h,$(1))" \
	PNR_PINS_V="$(call pnr_pins_v,$(1))" \
	PNR_REPAIR_ITERATIONS=$(PNR_REPAIR_ITERATIONS_$(1)) \
	PNR_BUDGET_UNIT=$(call pnr_budget,$(1)) \
	PNR_SOURCES="$(call pnr_sources,$(1))" \
	PNR_RAM_DIR=$(PNR_DIR)/$(1)/rams

.PHONY: pnr pnr-report

# Runs go in parallel, each in its own job slot. A failed run leaves the
# others going, and the report fails on any run without its figures.
pnr:
	@echo "pnr: $(PNR_JOBS) at once of $(words $(PNR_RUNS)), $(PNR_CORES) threads and $(PNR_MEM) GB each, or $(PNR_BIG_MEM) GB under the lock"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) --output-sync=line \
	  $(addprefix pnr-,$(PNR_RUNS)) || status=1; \
	$(CURDIR)/syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS) || status=1; \
	exit $$status

# A run starts from an empty folder, so that no figure of an earlier run can
# stand in for a step that failed.
pnr-%:
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $* started $$(date -u +%H:%M)"
	@$(CURDIR)/syn/pnr/rams.py $(PNR_DIR)/$*/rams $(call pnr_unit,$*) "$(PNR_PARAMS_$*)" \
	  $(call pnr_sources,$*) > $(PNR_DIR)/$*/rams.log 2>&1 || \
	  { echo "pnr $* RAM views failed (see $(PNR_DIR)/$*/rams.log)"; exit 1; }
	@cd $(PNR_DIR)/$* && $(call pnr_flow,$*) grt >> $(PNR_DIR)/$*/flow.log 2>&1 && \
	  $(call pnr_flow,$*,$(call pnr_route_cores,$*)) finish >> $(PNR_DIR)/$*/flow.log 2>&1 || \
	  { echo "pnr $* failed (see $(PNR_DIR)/$*/flow.log)"; exit 1; }
	@cd $(PNR_DIR)/$* && $(call pnr_flow,$*) RUN_SCRIPT=$(CURDIR)/syn/pnr/signoff.tcl \
	  RUN_LOG_NAME_STEM=signoff run > $(PNR_DIR)/$*/signoff.log 2>&1 || \
	  { echo "pnr $* signoff failed (see $(PNR_DIR)/$*/signoff.log)"; exit 1; }
	@echo "pnr $* finished $$(date -u +%H:%M)"

pnr-report:
	@$(CURDIR)/syn/pnr_report.py $(PNR_DIR) $(PNR_RUNS)

# Netlist simulation
-include dv/gls/gls.mk
