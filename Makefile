# Rizhao-SCC build, lint, elaboration and tests

SHELL := /bin/bash
BUILD := $(CURDIR)/build
TOP_F := rtl/rz_scc.f

# One job per core unless the caller chose. The Verilator builds below pass no
# -j of their own, so their C++ compiles take slots from this same pool.
JOBS ?= $(shell nproc)
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif
ifeq ($(filter -O% --output-sync%,$(MAKEFLAGS)),)
MAKEFLAGS += --output-sync=target
endif

# Verilator C++ optimisation
VERILATOR_OPT ?= -O1
VERILATOR_BUILD = -MAKEFLAGS "OPT_FAST=$(VERILATOR_OPT) OPT_SLOW=$(VERILATOR_OPT) OPT_GLOBAL=$(VERILATOR_OPT)"

# Testbenches are Verilated from paths relative to the tree and compiled
# through an object cache. A mutant build in a copy of the tree then compiles
# only the C++ that its fault changed and takes the rest from the base build.
# Verilator's runtime is built at VERILATOR_OPT in every build, so that the
# builds share its objects through the cache.
OBJ_CACHE ?= $(BUILD)/objcache
export RZ_OBJ_CACHE := $(OBJ_CACHE)
relative = $(patsubst $(CURDIR)/%,%,$(1))
unit_build = -MAKEFLAGS "OPT_FAST=$(1) OPT_SLOW=$(1) OPT_GLOBAL=$(VERILATOR_OPT) OBJCACHE=$(CURDIR)/dv/mutants/objcache.sh"

# Shipped builds: NumCu NumBanks DetEntries
BUILDS := 16x8x256 4x2x64 2x1x64
ELAB_BUILD := 16x8x256

# A test run leaves a .result file that holds its one PASS, KNOWN or FAIL line
report = cat $(1); ! grep -q '^FAIL' $(1)

.PHONY: all build lint elab test formal mutants clean FORCE

all: lint elab test

FORCE:

# Lint
LINT_RESULTS := $(foreach b,$(BUILDS),$(BUILD)/lint/verilator-$(b).result $(BUILD)/lint/slang-$(b).result)

$(BUILD)/lint/verilator-%.result: FORCE
	@mkdir -p $(@D)
	@IFS=x read cu bk det <<< "$*"; \
	if verilator --lint-only -Wall -f $(TOP_F) --top-module rz_scc_build \
	    -GNumCu=$$cu -GNumBanks=$$bk -GDetEntries=$$det > $(@D)/verilator-$*.log 2>&1; then \
	  echo "PASS lint verilator $*"; \
	else \
	  echo "FAIL lint verilator $* (see $(@D)/verilator-$*.log)"; \
	fi > $@

$(BUILD)/lint/slang-%.result: FORCE
	@mkdir -p $(@D)
	@IFS=x read cu bk det <<< "$*"; \
	if slang -q -f $(TOP_F) --top rz_scc_build -G NumCu=$$cu -G NumBanks=$$bk -G DetEntries=$$det \
	    > $(@D)/slang-$*.log 2>&1; then \
	  echo "PASS lint slang $*"; \
	else \
	  echo "FAIL lint slang $* (see $(@D)/slang-$*.log)"; \
	fi > $@

# Elaboration. Yosys reads the design once, at the largest build.
elab:
	@mkdir -p $(BUILD)/elab
	@b=$(ELAB_BUILD); IFS=x read cu bk det <<< "$$b"; \
	log=$(BUILD)/elab/$$b.log; \
	if ! yosys -q -l $$log -p "read_slang -f $(TOP_F) --top rz_scc_build -G NumCu=$$cu -G NumBanks=$$bk -G DetEntries=$$det; \
	    hierarchy -check -top rz_scc_build; proc; write_rtlil $(BUILD)/elab/$$b.il; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; opt_clean; check -assert" > /dev/null 2>&1; then \
	  echo "FAIL elab $$b (see $$log)"; exit 1; \
	fi; \
	if grep -B3 -E "connect .A [0-9]+'x+$$" $(BUILD)/elab/$$b.il | grep -q 'cell .buf'; then \
	  echo "FAIL elab $$b: undriven nets (read_slang ties them to x):"; \
	  grep -B4 -A1 -E "connect .A [0-9]+'x+$$" $(BUILD)/elab/$$b.il | grep -E 'connect .Y' | sort -u | head -20; \
	  exit 1; \
	fi; \
	echo "PASS elab $$b"

-include dv/model/model.mk
-include dv/det/det.mk
-include dv/l1/l1.mk
-include dv/l2/l2.mk
-include dv/l2/retire.mk
-include dv/xbar/xbar.mk
-include dv/mem/mem.mk
-include dv/ctrl/ctrl.mk
-include dv/tb/tb.mk
-include dv/murphi/model.mk
-include dv/formal/formal.mk
-include syn/syn.mk
-include dv/cov/cov.mk
-include syn/pnr.mk

lint: $(LINT_RESULTS) $(LINT_DET_RESULTS)
	@$(call report,$^)

# Every simulation binary. The testbench's C objects are made first, so that
# the 16x8 Verilation, the longest job, takes the first job slot instead of
# waiting behind the unit builds.
build:
	+@$(MAKE) --no-print-directory $(TB_OBJECTS)
	+@$(MAKE) --no-print-directory $(TB_BINARIES) $(L2_BINARIES) $(RETIRE_BINARIES) $(L1_BINARIES) $(DET_BINARIES) \
	  $(XBAR_BINARIES) $(MEM_BINARIES) $(CTRL_BINARIES) $(REFMODEL_TEST)

# Each test target comes from a fragment under dv/. A fragment that is gone
# must fail, not shrink the suite.
TEST_TARGETS := test-top test-l2 test-retire test-l1 test-det test-mem test-xbar test-ctrl test-model
test:
	@rc=0; found=""; \
	known=$$($(MAKE) -pRrq -j1 2>/dev/null | sed -n 's/^\(test-[a-z0-9]*\):.*/\1/p' | sort -u); \
	for t in $(TEST_TARGETS); do \
	  if echo "$$known" | grep -qx "$$t"; then \
	    found="$$found $$t"; \
	  else \
	    echo "FAIL $$t (target missing)"; rc=1; \
	  fi; \
	done; \
	$(MAKE) --no-print-directory -k $$found || rc=1; \
	exit $$rc

# Formal property sets. A fragment that is gone must fail, not pass empty.
formal: $(FORMAL_RESULTS)
	@if [ -z "$^" ]; then echo "FAIL formal (dv/formal/formal.mk missing)"; exit 1; fi
	@$(call report,$^)

# Deliberate one-line faults, each applied to a copy of the tree and run
# against the one test its row names. Rows settled by a proof or a waiver are
# listed, not run. Every other row's result is compared with the outcome its
# row records: killed must be killed, and a row recorded open (open: reason)
# must survive, which is reported as a known issue. Any other result fails,
# as does a row that does not build, runs out of time or lost its line. The
# rows share this make's job slots through the jobserver.
MUTANT_JOBS ?= $(JOBS)
MUTANT_TABLE ?= dv/mutants/mutants.tsv
mutants:
	@mkdir -p $(BUILD)/mutants
	+@start=$$(date +%s); \
	awk -F'\t' '$$1 ~ /^M[0-9]+$$/ && $$9 ~ /^(equivalent|waived)/ { print "NOTE mutant " $$1 " not run: " $$9 }' $(MUTANT_TABLE); \
	awk -F'\t' '$$1 ~ /^M[0-9]+$$/ && $$9 !~ /^(equivalent|waived)/ { print $$1 }' $(MUTANT_TABLE) | \
	  MUTANT_TABLE=$(MUTANT_TABLE) xargs -P $(MUTANT_JOBS) -n 1 dv/mutants/run.sh > $(BUILD)/mutants/results.txt; \
	sort $(BUILD)/mutants/results.txt | awk '\
	  FNR == NR { split($$0, f, "\t"); want[f[1]] = f[9]; next } \
	  / killed in [0-9]+ s$$/ && want[$$1] == "killed" { print "PASS mutant " $$0; next } \
	  / survived in [0-9]+ s$$/ && want[$$1] ~ /^open: / { print "KNOWN mutant " $$0; next } \
	  / (killed|survived) in [0-9]+ s$$/ { print "FAIL mutant " $$0 ", recorded " want[$$1]; bad = 1; next } \
	  { print "FAIL mutant " $$0; bad = 1 } \
	  END { exit bad }' $(MUTANT_TABLE) -; rc=$$?; \
	echo "mutants: $$(grep -c . $(BUILD)/mutants/results.txt) rows in $$(($$(date +%s) - start)) s with $(MUTANT_JOBS) jobs"; \
	exit $$rc

clean:
	rm -rf $(BUILD)
