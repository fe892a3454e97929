# Rizhao-SCC build, lint, elaboration and tests

SHELL := /bin/bash
BUILD := $(CURDIR)/build
TOP_F := rtl/rz_scc.f

# Shipped builds: NumCu NumBanks DetEntries
BUILDS := 16x8x256 4x2x64 2x1x64

.PHONY: all lint elab test mutants clean

all: lint elab test

lint:
	@set -e; for b in $(BUILDS); do \
	  IFS=x read cu bk det <<< "$$b"; \
	  echo "lint verilator $$b"; \
	  verilator --lint-only -Wall -f $(TOP_F) --top-module rz_scc_build -GNumCu=$$cu -GNumBanks=$$bk -GDetEntries=$$det; \
	  echo "lint slang $$b"; \
	  slang -q -f $(TOP_F) --top rz_scc_build -G NumCu=$$cu -G NumBanks=$$bk -G DetEntries=$$det; \
	done
	@$(MAKE) --no-print-directory lint-det
	@echo "PASS lint"

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  IFS=x read cu bk det <<< "$$b"; \
	  echo "elab yosys $$b"; \
	  yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -f $(TOP_F) --top rz_scc_build -G NumCu=$$cu -G NumBanks=$$bk -G DetEntries=$$det; \
	    hierarchy -check -top rz_scc_build; proc; write_rtlil $(BUILD)/elab/$$b.il; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; opt_clean; check -assert"; \
	  if grep -B3 -E "connect .A [0-9]+'x+$$" $(BUILD)/elab/$$b.il | grep -q 'cell .buf'; then \
	    echo "FAIL elab $$b: undriven nets (read_slang ties them to x):"; \
	    grep -B4 -A1 -E "connect .A [0-9]+'x+$$" $(BUILD)/elab/$$b.il | grep -E 'connect .Y' | sort -u | head -20; \
	    exit 1; \
	  fi; \
	done
	@echo "PASS elab"

-include dv/model/model.mk
-include dv/det/det.mk
-include dv/l1/l1.mk
-include dv/l2/l2.mk
-include dv/xbar/xbar.mk
-include dv/mem/mem.mk
-include dv/ctrl/ctrl.mk
-include dv/tb/tb.mk
-include dv/murphi/model.mk


# Each test target comes from a fragment under dv/. A fragment that is gone
# must fail, not shrink the suite.
TEST_TARGETS := test-model test-xbar test-mem test-ctrl test-l1 test-l2 test-det test-top
test:
	@rc=0; known=$$($(MAKE) -pRrq 2>/dev/null | sed -n 's/^\(test-[a-z0-9]*\):.*/\1/p' | sort -u); \
	for t in $(TEST_TARGETS); do \
	  if echo "$$known" | grep -qx "$$t"; then \
	    $(MAKE) --no-print-directory $$t || rc=1; \
	  else \
	    echo "FAIL $$t (target missing)"; rc=1; \
	  fi; \
	done; exit $$rc

# Deliberate one-line faults, each applied to a copy of the tree and run
# against the one test its row names. A survivor is reported as a known issue,
# and a row that does not build or runs out of time fails.
MUTANT_JOBS ?= $(shell nproc)
MUTANT_TABLE ?= dv/mutants/mutants.tsv
mutants:
	@mkdir -p $(BUILD)/mutants
	@start=$$(date +%s); \
	awk -F'\t' '$$1 ~ /^M[0-9]+$$/ { print $$1 }' $(MUTANT_TABLE) | \
	  MUTANT_TABLE=$(MUTANT_TABLE) xargs -P $(MUTANT_JOBS) -n 1 dv/mutants/run.sh > $(BUILD)/mutants/results.txt; \
	sort $(BUILD)/mutants/results.txt | awk '\
	  / killed in [0-9]+ s$$/ { print "PASS mutant " $$0; next } \
	  / survived in [0-9]+ s$$/ { print "KNOWN mutant " $$0; next } \
	  { print "FAIL mutant " $$0; bad = 1 } \
	  END { exit bad }'; rc=$$?; \
	echo "mutants: $$(grep -c . $(BUILD)/mutants/results.txt) rows in $$(($$(date +%s) - start)) s with $(MUTANT_JOBS) jobs"; \
	exit $$rc

clean:
	rm -rf $(BUILD)
