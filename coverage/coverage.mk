# Line and branch coverage of the RTL, one report a build, from the data that
# the runs of make test leave behind

COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_FLAGS ?= --coverage-line --coverage-user
COVERAGE_TARGET ?= 90
COVERAGE_TEST_DIR ?= $(BUILD)/test
COVERAGE_BUILDS := stack barrier
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# The barrier build's file list holds the stack unit too, which it never
# instantiates.
COVERAGE_UNUSED_stack :=
COVERAGE_UNUSED_barrier := --unused rtl/cws_div_stack.sv

.PHONY: coverage

coverage:
	$(call need,$(VERILATOR_COVERAGE) $(PYTHON))
	@if [ ! -f $(COVERAGE_TEST_DIR)/stack/jobs.txt ] || [ ! -f $(COVERAGE_TEST_DIR)/barrier/jobs.txt ]; then \
	  echo "coverage: no test data in $(COVERAGE_TEST_DIR), running make test first"; \
	  $(MAKE) --no-print-directory test || true; \
	fi
	@status=0; \
	for build in $(COVERAGE_BUILDS); do \
	  runs=$(COVERAGE_TEST_DIR)/$$build; out=$(COVERAGE_DIR)/$$build; \
	  rm -rf $$out && mkdir -p $$out; \
	  echo "coverage: $$build build"; \
	  set -- $$runs/data/*.dat; \
	  if [ -f "$$1" ]; then \
	    $(VERILATOR_COVERAGE) --write $$out/merged.dat "$$@" && \
	    $(VERILATOR_COVERAGE) --write-info $$out/merged.info $$out/merged.dat && \
	    $(VERILATOR_COVERAGE) --annotate $$out/annotated $$out/merged.dat >$$out/annotate.log || status=1; \
	  else \
	    echo "coverage: no test of the $$build build wrote coverage data"; status=1; \
	  fi; \
	  unused=; [ $$build = barrier ] && unused="$(COVERAGE_UNUSED_barrier)"; \
	  $(PYTHON) coverage/report.py --info $$out/merged.info --data $$out/merged.dat \
	    --jobs $$runs/jobs.txt --runs $$runs --sources rtl/cws_$$build.f $$unused \
	    --exclusions coverage/exclusions.txt --exclusions coverage/exclusions_$$build.txt \
	    --known dv/tests/known_issues.txt \
	    --plan doc/verification.rst --target $(COVERAGE_TARGET) | tee $$out/report.txt; \
	  tail -n 1 $$out/report.txt | grep -qx 'coverage: passed' || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi; \
	echo "coverage: passed for both builds"
