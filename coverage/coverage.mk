# Line and branch coverage of the RTL, one report a build, from the data that
# the runs of make test leave behind

COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_FLAGS ?= --coverage-line --coverage-user
COVERAGE_TARGET ?= 90
COVERAGE_TEST_DIR ?= $(BUILD)/test
COVERAGE_BUILDS := stack barrier lsu mma
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# Each build: folders of runs under the test folder, RTL file list,
# exclusion files and test plan. The load-store unit is measured over its
# standalone runs at both sizes and its unit testbenches, the
# matrix-multiply-accumulate unit over its standalone runs at both sizes.
COVERAGE_RUNS_stack := stack
COVERAGE_RUNS_barrier := barrier
COVERAGE_RUNS_lsu := lsu/full lsu/proof lsu/units
COVERAGE_RUNS_mma := mma/full mma/layout
COVERAGE_SOURCES_stack := rtl/cws_stack.f
COVERAGE_SOURCES_barrier := rtl/cws_barrier.f
COVERAGE_SOURCES_lsu := rtl/cws_lsu.f
COVERAGE_SOURCES_mma := rtl/cws_mma.f
COVERAGE_EXCLUSIONS_stack := coverage/exclusions.txt coverage/exclusions_stack.txt
COVERAGE_EXCLUSIONS_barrier := coverage/exclusions.txt coverage/exclusions_barrier.txt
COVERAGE_EXCLUSIONS_lsu := coverage/exclusions_lsu.txt
COVERAGE_EXCLUSIONS_mma := coverage/exclusions_mma.txt
COVERAGE_PLAN_stack := doc/verification.rst
COVERAGE_PLAN_barrier := doc/verification.rst
COVERAGE_PLAN_lsu := doc/lsu_verification.rst
COVERAGE_PLAN_mma := doc/verification.rst

# The barrier build's file list holds the stack unit too, which it never
# instantiates.
COVERAGE_UNUSED_barrier := --unused rtl/cws_div_stack.sv

COVERAGE_JOBS := $(foreach build,$(COVERAGE_BUILDS),$(addsuffix /jobs.txt,$(addprefix $(COVERAGE_TEST_DIR)/,$(COVERAGE_RUNS_$(build)))))

.PHONY: coverage

coverage:
	$(call need,$(VERILATOR_COVERAGE) $(PYTHON))
	@for jobs in $(COVERAGE_JOBS); do \
	  if [ ! -f $$jobs ]; then \
	    echo "coverage: no test data in $(COVERAGE_TEST_DIR), running make test first"; \
	    $(MAKE) --no-print-directory test || true; \
	    break; \
	  fi; \
	done
	@status=0; \
	$(foreach build,$(COVERAGE_BUILDS), \
	  out=$(COVERAGE_DIR)/$(build); \
	  rm -rf $$out && mkdir -p $$out; \
	  echo "coverage: $(build) build"; \
	  files=; \
	  for data in $(foreach runs,$(COVERAGE_RUNS_$(build)),$(COVERAGE_TEST_DIR)/$(runs)/data/*.dat); do \
	    [ -f "$$data" ] && files="$$files $$data"; \
	  done; \
	  set -- $$files; \
	  if [ $$# -gt 0 ]; then \
	    $(VERILATOR_COVERAGE) --write $$out/merged.dat "$$@" && \
	    $(VERILATOR_COVERAGE) --write-info $$out/merged.info $$out/merged.dat && \
	    $(VERILATOR_COVERAGE) --annotate $$out/annotated $$out/merged.dat >$$out/annotate.log || status=1; \
	  else \
	    echo "coverage: no test of the $(build) build wrote coverage data"; status=1; \
	  fi; \
	  $(PYTHON) coverage/report.py --info $$out/merged.info --data $$out/merged.dat \
	    $(addprefix --runs $(COVERAGE_TEST_DIR)/,$(COVERAGE_RUNS_$(build))) \
	    --sources $(COVERAGE_SOURCES_$(build)) $(COVERAGE_UNUSED_$(build)) \
	    $(addprefix --exclusions ,$(COVERAGE_EXCLUSIONS_$(build))) \
	    --known dv/tests/known_issues.txt \
	    --plan $(COVERAGE_PLAN_$(build)) --target $(COVERAGE_TARGET) | tee $$out/report.txt; \
	  tail -n 1 $$out/report.txt | grep -qx 'coverage: passed' || status=1;) \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi; \
	echo "coverage: passed for every build"
