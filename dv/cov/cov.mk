# Line, branch and cover-point coverage of the RTL: make coverage

COV_DIR := $(BUILD)/cov
COV_SV := $(sort $(wildcard $(CURDIR)/dv/cov/*.sv))
COV_CPP := $(CURDIR)/dv/cov/rz_cov_file.cpp
COV_EXCLUSIONS := $(CURDIR)/dv/cov/exclusions.txt
COV_TARGETS ?= test-top test-l1 test-l2 test-det test-mem test-xbar test-ctrl

# The 16x8 top level is left out, because its build alone takes about 5 GB
# and six minutes. The detector unit build runs at 16 CUs and 8 banks
# instead. The 16x8 crossbar unit build is left out too, because with its
# bound properties and coverage points its Verilation and C++ took over 15
# minutes on one core, and the 2x1 and 4x2 crossbar builds reach the same
# lines.
COV_CONFIGS ?= 4x2 2x1
COV_XBAR_BUILDS ?= 2x1x1 4x2x4

# The tests run again on binaries of their own under build/cov, built with
# COVERAGE set in a sub-make. Each run writes its own file into runs/.
COV_MAKE := $(MAKE) --no-print-directory COVERAGE=1 TB_CONFIGS="$(COV_CONFIGS)" \
  L1_BUILD=$(COV_DIR)/l1 L2_BUILD=$(COV_DIR)/l2 DET_DIR=$(COV_DIR)/det XBAR_DIR=$(COV_DIR)/xbar \
  XBAR_BUILDS="$(COV_XBAR_BUILDS)" \
  MEM_BUILD=$(COV_DIR)/mem CTRL_BUILD=$(COV_DIR)/ctrl TB_BUILD=$(COV_DIR)/tb

ifdef COVERAGE
COV_VFLAGS := --coverage-line --coverage-user $(call relative,$(COV_SV)) $(COV_CPP) -CFLAGS -I$(CURDIR)
export RZ_COV_DIR := $(COV_DIR)/runs
$(L1_BINARIES) $(L2_BINARIES) $(DET_BINARIES) $(XBAR_BINARIES) $(MEM_BINARIES) $(CTRL_BINARIES) $(TB_BINARIES): \
  $(COV_SV) $(COV_CPP)

.PHONY: coverage-objects coverage-binaries
coverage-objects: $(TB_OBJECTS)
coverage-binaries: $(TB_BINARIES) $(L2_BINARIES) $(L1_BINARIES) $(DET_BINARIES) $(XBAR_BINARIES) $(MEM_BINARIES) \
  $(CTRL_BINARIES)
endif

.PHONY: coverage coverage-build coverage-report

coverage-build:
	+@$(COV_MAKE) coverage-objects
	+@$(COV_MAKE) coverage-binaries

# A test that fails here fails the coverage stage too. Its PASS lines stay in
# tests.log, since make test prints them already.
coverage: coverage-build
	@rm -rf $(COV_DIR)/runs
	@mkdir -p $(COV_DIR)/runs
	+@rc=0; $(COV_MAKE) -k $(COV_TARGETS) > $(COV_DIR)/tests.log 2>&1 || rc=1; \
	grep -h '^FAIL' $(COV_DIR)/tests.log | sed 's/^FAIL /FAIL coverage run: /'; \
	echo "coverage run: $$(grep -c '^PASS' $(COV_DIR)/tests.log) tests passed, $$(grep -c '^KNOWN' $(COV_DIR)/tests.log) known, $$(ls $(COV_DIR)/runs | wc -l) coverage files"; \
	$(MAKE) --no-print-directory coverage-report || rc=1; exit $$rc

coverage-report:
	@runs=$$(ls $(COV_DIR)/runs/*.dat 2> /dev/null | wc -l); \
	if [ "$$runs" = 0 ]; then echo "FAIL coverage: no coverage data in $(COV_DIR)/runs"; exit 1; fi; \
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/runs/*.dat > $(COV_DIR)/merge.log 2>&1 \
	  || { echo "FAIL coverage: merge failed (see $(COV_DIR)/merge.log)"; exit 1; }; \
	python3 $(CURDIR)/dv/cov/rollup.py --root $(CURDIR) --exclusions $(COV_EXCLUSIONS) \
	  --runs $$runs $(COV_DIR)/merged.dat | tee $(COV_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
