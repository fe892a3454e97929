# Formal property sets: SymbiYosys at small sizes, one job per set

FORMAL_DIR := $(CURDIR)/build/formal
FORMAL_SETS := xbar mshr tags det mem walk

# Task of each set's .sby file: prove is unbounded (abc pdr), bmc is bounded
# at the depth that file gives
FORMAL_TASK_xbar := prove
FORMAL_TASK_mshr := bmc
FORMAL_TASK_tags := bmc
FORMAL_TASK_det := bmc
FORMAL_TASK_mem := bmc
FORMAL_TASK_walk := prove

FORMAL_SIZE_xbar := 2 CUs, 2 banks, crosspoint depth 2, two reserved request entries
FORMAL_SIZE_mshr := 4 entries, 2 replays in flight
FORMAL_SIZE_tags := 8 sets of 4 ways, 3-bit tags
FORMAL_SIZE_det := 2 CUs, 1 bank, 8 entries, 1 sync slot
FORMAL_SIZE_mem := 2 banks, write-back queue of 2
FORMAL_SIZE_walk := 8 sets of 4 ways, 2 CUs

# Every run is capped at 4 GB and FORMAL_TIMEOUT seconds, and a run that
# hits either fails. The time limit goes into a copy of the .sby file, so
# that sby stops its own engines, and a backstop a minute later kills sby.
FORMAL_TIMEOUT ?= 480
FORMAL_MEMORY_KB := 4194304

FORMAL_RESULTS := $(foreach s,$(FORMAL_SETS),$(FORMAL_DIR)/$(s).result)

.PHONY: formal-faults

# The MSHR and tag proofs read the packages at a smaller size. A sed that
# no longer matches fails the build instead of proving the full size.
$(FORMAL_DIR)/rz_pkg_mshr4.sv: $(CURDIR)/rtl/common/rz_pkg.sv
	@mkdir -p $(@D)
	@sed 's/localparam int unsigned NumMshr = 64;/localparam int unsigned NumMshr = 4;/' $< > $@.tmp
	@grep -q 'NumMshr = 4;' $@.tmp || { echo "FAIL formal: NumMshr not found in rz_pkg"; exit 1; }
	@mv $@.tmp $@

$(FORMAL_DIR)/rz_l2_pkg_small.sv: $(CURDIR)/rtl/l2/rz_l2_pkg.sv
	@mkdir -p $(@D)
	@sed -e 's/L2Ways = 16;/L2Ways = 4;/' -e 's/L2WayW = 4;/L2WayW = 2;/' \
	  -e 's/L2Sets = 64;/L2Sets = 8;/' -e 's/L2SetW = 6;/L2SetW = 3;/' $< > $@.tmp
	@test $$(grep -cE 'L2Ways = 4;|L2WayW = 2;|L2Sets = 8;|L2SetW = 3;' $@.tmp) -eq 4 \
	  || { echo "FAIL formal: L2 geometry not found in rz_l2_pkg"; exit 1; }
	@mv $@.tmp $@

$(FORMAL_DIR)/mshr.result: $(FORMAL_DIR)/rz_pkg_mshr4.sv
$(FORMAL_DIR)/tags.result: $(FORMAL_DIR)/rz_l2_pkg_small.sv
$(FORMAL_DIR)/walk.result: $(FORMAL_DIR)/rz_l2_pkg_small.sv

# One PASS line with the proof kind and depth, or FAIL with the log
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(@D)
	@set=$*; task=$(FORMAL_TASK_$*); work=$(FORMAL_DIR)/$$set; sby_file=$(FORMAL_DIR)/$$set.sby; \
	sed 's/^\[options\]$$/[options]\ntimeout $(FORMAL_TIMEOUT)/' dv/formal/$$set.sby > $$sby_file; \
	depth=$$(sed -n "s/^$$task: depth \([0-9]*\)$$/\1/p" $$sby_file); \
	if [ "$$task" = prove ]; then kind="unbounded proof (abc pdr)"; \
	else kind="bounded check to depth $$depth (abc bmc3)"; fi; \
	start=$$(date +%s); \
	( ulimit -v $(FORMAL_MEMORY_KB); \
	  timeout --kill-after=10 $$(($(FORMAL_TIMEOUT) + 60)) sby -f -d $$work $$sby_file $$task ) \
	  > $(FORMAL_DIR)/$$set.log 2>&1; \
	seconds=$$(($$(date +%s) - start)); \
	if [ "$$(cat $$work/status 2>/dev/null | cut -d' ' -f1)" = PASS ]; then \
	  echo "PASS formal $$set: $$kind, $(FORMAL_SIZE_$*), $$seconds s"; \
	else \
	  echo "FAIL formal $$set: $$kind did not pass in $$seconds s (see $(FORMAL_DIR)/$$set.log)"; \
	fi > $@

# Each set against one planted fault, on a copy of the tree
formal-faults:
	@bash dv/formal/faults.sh
