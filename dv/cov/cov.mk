# Line, branch and cover-point coverage of the RTL: make coverage

COV_DIR := $(BUILD)/cov
COV_SV := $(sort $(wildcard $(CURDIR)/dv/cov/*.sv))
COV_CPP := $(CURDIR)/dv/cov/rz_cov_file.cpp
COV_EXCLUSIONS := $(CURDIR)/dv/cov/exclusions.txt

# The 16x8 top level is left out, because its build alone takes about 5 GB
# and six minutes. The detector unit build runs at 16 CUs and 8 banks
# instead. The 16x8 crossbar unit build is left out too, because with its
# bound properties and coverage points its Verilation and C++ took over 15
# minutes on one core, and the 2x1 and 4x2 crossbar builds reach the same
# lines.
COV_CONFIGS ?= 4x2 2x1
COV_XBAR_BUILDS ?= 2x1x1 4x2x4

# Every other simulation binary is built with coverage, so the tests of make
# test measure it as they run. Each run writes its file next to its result,
# and the report merges the files of exactly these runs.
COV_BINARIES := $(L1_BINARIES) $(L2_BINARIES) $(DET_BINARIES) $(MEM_BINARIES) $(CTRL_BINARIES) \
  $(foreach b,$(COV_XBAR_BUILDS),$(XBAR_DIR)/$(b)/Vrz_xbar_tb) \
  $(foreach c,$(COV_CONFIGS),$(TB_BUILD)/$(c)/Vrz_tb_top)
COV_RESULTS := $(L1_RESULTS) $(L2_RESULTS) $(DET_RESULTS) $(MEM_RESULTS) $(CTRL_RESULTS) \
  $(foreach b,$(COV_XBAR_BUILDS),$(call xbar_results,$(b))) \
  $(foreach c,$(COV_CONFIGS),$(call tb_results,$(c)))

# Paths relative to the tree, so that a mutant build in a copy of the tree
# passes the same options and finds its objects in the object cache
COV_VFLAGS = $(if $(filter $(COV_BINARIES),$@),--coverage-line --coverage-user $(call relative,$(COV_SV) $(COV_CPP)))
$(COV_BINARIES): $(COV_SV) $(COV_CPP)
$(COV_RESULTS): export RZ_COV_FILE = $(@:.result=.dat)

.PHONY: coverage coverage-report

# The same test runs as make test, on the same binaries
coverage:
	@mkdir -p $(COV_DIR)
	+@$(MAKE) --no-print-directory -k $(COV_RESULTS) > $(COV_DIR)/tests.log 2>&1; \
	$(MAKE) --no-print-directory coverage-report

# Reads the results and coverage files that the last test runs left. A test
# that failed fails the report too, and so does a missing result or a passed
# run without its file.
coverage-report:
	@mkdir -p $(COV_DIR)
	@rc=0; passed=0; known=0; failed=0; files=(); \
	for result in $(COV_RESULTS); do \
	  data=$${result%.result}.dat; \
	  if [ ! -s $$result ]; then echo "FAIL coverage: no result $$result (run make test or make coverage)"; rc=1; continue; fi; \
	  case $$(head -c 5 $$result) in \
	    PASS*) passed=$$((passed + 1)) ;; \
	    KNOWN) known=$$((known + 1)) ;; \
	    *) failed=$$((failed + 1)) ;; \
	  esac; \
	  if [ -s $$data ]; then files+=($$data); \
	  elif grep -q '^PASS' $$result; then echo "FAIL coverage: no coverage file from $$(cat $$result)"; rc=1; fi; \
	done; \
	echo "coverage runs: $$passed passed, $$known known, $$failed failed, $${#files[@]} coverage files"; \
	if [ $$failed -gt 0 ]; then echo "FAIL coverage: $$failed of its runs failed their test"; rc=1; fi; \
	if [ $${#files[@]} = 0 ]; then echo "FAIL coverage: no coverage data"; exit 1; fi; \
	printf '%s\n' "$${files[@]}" > $(COV_DIR)/files.txt; \
	verilator_coverage --write $(COV_DIR)/merged.dat $$(cat $(COV_DIR)/files.txt) > $(COV_DIR)/merge.log 2>&1 \
	  || { echo "FAIL coverage: merge failed (see $(COV_DIR)/merge.log)"; exit 1; }; \
	python3 $(CURDIR)/dv/cov/rollup.py --root $(CURDIR) --exclusions $(COV_EXCLUSIONS) \
	  --runs $${#files[@]} $(COV_DIR)/merged.dat | tee $(COV_DIR)/report.txt; \
	[ $${PIPESTATUS[0]} = 0 ] && exit $$rc
