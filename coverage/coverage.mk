# Line and branch coverage of the RTL over every unit and top-level test

COVERAGE_DIR ?= $(BUILD)/coverage
COVERAGE_FLAGS ?= --coverage-line --coverage-user
COVERAGE_TARGET ?= 90
COVERAGE_TIMEOUT ?= 1200
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

COVERAGE_BUILD = $(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS) -j $(NPROC)
COVERAGE_TESTS := dv/tests/tests.txt
COVERAGE_TOP_FILES := rtl/cws_stack.f formal/cws_sva.f dv/tb/files.f

# One test: label, seed, binary, then its own plusargs
define COVERAGE_RUN_ONE
label=$$1; seed=$$2; binary=$$3; shift 3; \
timeout $(COVERAGE_TIMEOUT) $$binary $(call VERILATOR_RUN,$$seed) \
  +verilator+coverage+file+$(COVERAGE_DIR)/data/$$label.dat "$$@" \
  >$(COVERAGE_DIR)/logs/$$label.log 2>&1; \
echo $$? >$(COVERAGE_DIR)/logs/$$label.status
endef
export COVERAGE_RUN_ONE

.PHONY: coverage

coverage:
	$(call need,$(VERILATOR) $(VERILATOR_COVERAGE) $(PYTHON))
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.*
	@mkdir -p $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs
	@status=0; jobs=$(COVERAGE_DIR)/jobs.txt; : >$$jobs; \
	for list in dv/unit/*/files.f; do \
	  [ -f $$list ] || continue; \
	  top=tb_$$(basename $$(dirname $$list)); \
	  echo "coverage: build $$top"; \
	  if $(COVERAGE_BUILD) -f $$list --top-module $$top --Mdir $(COVERAGE_DIR)/$$top -o $$top \
	    >$(COVERAGE_DIR)/logs/$$top.build.log 2>&1; then \
	    echo "$$top 1 $(COVERAGE_DIR)/$$top/$$top +seed=1" >>$$jobs; \
	  else \
	    echo "coverage: $$top does not build, see $(COVERAGE_DIR)/logs/$$top.build.log"; status=1; \
	  fi; \
	done; \
	if ! awk 'NF && $$1 !~ /^#/ { if (NF != 2 || $$2 !~ /^[0-9]+$$/) { print FILENAME ": line \"" $$0 "\" is not NAME SEED"; bad = 1 } } \
	  END { exit bad }' $(COVERAGE_TESTS); then status=1; fi; \
	echo "coverage: build tb_top"; \
	if $(COVERAGE_BUILD) $(addprefix -f ,$(COVERAGE_TOP_FILES)) --top-module tb_top \
	  --Mdir $(COVERAGE_DIR)/tb_top -o tb_top >$(COVERAGE_DIR)/logs/tb_top.build.log 2>&1; then \
	  awk 'NF == 2 && $$1 !~ /^#/ { print $$1 "-" $$2, $$2, "$(COVERAGE_DIR)/tb_top/tb_top", "+test=" $$1, "+seed=" $$2 }' \
	    $(COVERAGE_TESTS) >>$$jobs; \
	else \
	  echo "coverage: tb_top does not build, see $(COVERAGE_DIR)/logs/tb_top.build.log"; status=1; \
	fi; \
	echo "coverage: run $$(wc -l <$$jobs) tests, $(NPROC) at a time"; \
	xargs -r -P $(NPROC) -L 1 sh -c "$$COVERAGE_RUN_ONE" sh <$$jobs; \
	set -- $(COVERAGE_DIR)/data/*.dat; \
	if [ -f "$$1" ]; then \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat "$$@" && \
	  $(VERILATOR_COVERAGE) --write-info $(COVERAGE_DIR)/merged.info $(COVERAGE_DIR)/merged.dat && \
	  $(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat \
	    >$(COVERAGE_DIR)/logs/annotate.log || status=1; \
	else \
	  echo "coverage: no test wrote coverage data"; status=1; \
	fi; \
	$(PYTHON) coverage/report.py --info $(COVERAGE_DIR)/merged.info --data $(COVERAGE_DIR)/merged.dat \
	  --jobs $$jobs --runs $(COVERAGE_DIR) --exclusions coverage/exclusions.txt \
	  --plan doc/verification.rst --target $(COVERAGE_TARGET) | tee $(COVERAGE_DIR)/report.txt; \
	tail -n 1 $(COVERAGE_DIR)/report.txt | grep -qx 'coverage: passed' || exit 1; \
	if [ $$status -ne 0 ]; then echo "coverage: FAILED"; exit 1; fi
