# Layout of every block at the layout size on ASAP7, with its checks (make pnr)

# Each block has its own layout settings and constraints
PNR_CONFIG_top := syn/config.mk
PNR_CONFIG_lsu := syn/lsu_config.mk
PNR_CONFIG_mma := syn/mma_config.mk
PNR_SDC_top := syn/layout.sdc
PNR_SDC_lsu := syn/lsu_layout.sdc
PNR_SDC_mma := syn/mma_layout.sdc
PNR_CONFIG := $(PNR_CONFIG_$(BLOCK))
PNR_SDC := $(PNR_SDC_$(BLOCK))
PNR_REPORT_TCL := syn/layout_report.tcl
PNR_REPORT := tools/pnr_report.sh
PNR_DIR := build/pnr$(BUILD_TAG)
PNR_FLOW_TARGET ?= finish
PNR_CORES ?= $(shell nproc)

# Netlist of the layout size and what it is made from
PNR_SYNTH_DIR := build/synth/layout$(BUILD_TAG)
PNR_NETLIST := $(PNR_SYNTH_DIR)/$(SYNTH_TOP).v
PNR_SOURCES = $(shell cat $(SYNTH_FILE_LIST) 2>/dev/null | sed -e 's/\#.*//' -e 's://.*::' | grep -v '^[[:space:]]*$$')
PNR_SYNTH_INPUTS = $(wildcard $(SYNTH_FILE_LIST)) $(PNR_SOURCES) \
  tools/synth.mk $(SYNTH_SCRIPT) $(SYNTH_SDC)

# Clock latency of the neighbours, as the layout constraints give it. The
# report checks it against the smallest insertion delay of our own tree.
PNR_NEIGHBOUR_LATENCY = $(shell awk '$$1 == "set" && $$2 == "neighbour_latency" { print $$3 }' $(PNR_SDC))

# Stock OpenROAD-flow-scripts run by laypnr in place of openroad. The flow
# gets gatesyn's netlist, so its own synthesis step only copies the file.
# Its settings, constraints and report script live in syn/.
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
  SDC_FILE=$(abspath $(PNR_SDC)) \
  WORK_HOME=$(abspath $(PNR_DIR)) \
  OPENROAD_EXE=$(shell command -v $(ROUTER)) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) \
  NUM_CORES=$(PNR_CORES)

# Sign-off figures by corner from the last step that the flow finished,
# timed against PNR_SDC, then the summary, which fails on any violation or
# missing report
PNR_SIGNOFF = { $(PNR_FLOW) run RUN_SCRIPT=$(abspath $(PNR_REPORT_TCL)) RUN_LOG_NAME_STEM=signoff \
    >$(PNR_DIR)/signoff.log 2>&1 \
  || { tail -n 20 $(PNR_DIR)/signoff.log >&2; echo "pnr: the sign-off report did not run" >&2; false; }; } \
  && bash $(PNR_REPORT) $(PNR_DIR) "$$(cat $(PNR_DIR)/flow_seconds 2>/dev/null || echo '?')" \
    "$(PNR_NEIGHBOUR_LATENCY)" $(SYNTH_TOP) $(SYNTH_CLOCK_PERIOD)

# Steps of make pnr for each block, and the target that runs each. The
# routed netlist is proved alone, since make equivalence covers the others.
PNR_STEPS := layout sign-off equivalence gatesim
PNR_STEP_TARGET_layout := pnr-flow
PNR_STEP_TARGET_sign-off := pnr-report
PNR_STEP_TARGET_equivalence := equivalence EQCHECK_SIZES=routed
PNR_STEP_TARGET_gatesim := gatesim
PNR_RUNS = $(if $(EVERY_BLOCK),$(BLOCK_RUNS),$(if $(filter lsu mma,$(BLOCK)),$(BLOCK),$(DIVERGENCE)))
pnr_run_arguments = $(if $(EVERY_BLOCK),$(BLOCK_RUN_ARGUMENTS_$(1)),BLOCK=$(BLOCK) DIVERGENCE=$(DIVERGENCE))

.PHONY: pnr pnr-flow pnr-report

# Every step of every block runs whatever the others give, and the summary
# has one line a block and step
pnr:
	$(if $(EVERY_BLOCK),@true,$(call check_build,pnr))
	@status=0; summary=; \
	$(foreach run,$(PNR_RUNS),$(foreach step,$(PNR_STEPS), \
	  echo "pnr: $(run), $(step)"; \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $(PNR_STEP_TARGET_$(step)) $(call pnr_run_arguments,$(run)); \
	  then verdict=passed; else verdict=FAILED; status=1; fi; \
	  summary="$$summary$$(printf '\n  %-8s %-12s %-7s %6d s' $(run) $(step) $$verdict $$(( $$(date +%s) - start )))"; \
	  echo;)) \
	echo "pnr: summary"; \
	printf '%s\n' "$${summary#?}"; \
	if [ $$status -ne 0 ]; then echo "pnr: FAILED"; exit 1; fi; \
	echo "pnr: passed"

# The layout times the netlist itself, so a synthesis estimate that
# misses setup does not stop it.
$(PNR_NETLIST): $(PNR_SYNTH_INPUTS)
	$(MAKE) --no-print-directory synth SYNTH_SIZE=layout BLOCK=$(BLOCK) DIVERGENCE=$(DIVERGENCE) SYNTH_SETUP_CHECK=0

# The layout of the selected block alone, without its checks. The last
# layout is removed before the netlist is built, so that no later step
# checks it when the synthesis fails.
pnr-flow:
	$(call check_build,pnr)
	@command -v $(ROUTER) >/dev/null 2>&1 || { echo "pnr: $(ROUTER) is not on PATH" >&2; exit 1; }
	@[ -n "$(FLOW_HOME)" ] && [ -f "$(FLOW_HOME)/Makefile" ] || { echo "pnr: FLOW_HOME does not hold the flow" >&2; exit 1; }
	@rm -rf $(addprefix $(PNR_DIR)/,results reports logs objects flow_seconds) && mkdir -p $(PNR_DIR)
	@$(MAKE) --no-print-directory $(PNR_NETLIST) BLOCK=$(BLOCK) DIVERGENCE=$(DIVERGENCE)
	@echo "pnr: $(SYNTH_BUILD_NAME), flow to '$(PNR_FLOW_TARGET)' on $(PNR_CORES) cores, log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	$(PNR_FLOW) $(PNR_FLOW_TARGET) >$(PNR_DIR)/flow.log 2>&1; status=$$?; \
	echo $$(( $$(date +%s) - start )) >$(PNR_DIR)/flow_seconds; \
	if [ $$status -ne 0 ]; then \
	  tail -n 30 $(PNR_DIR)/flow.log >&2; echo "pnr: the flow stopped, see $(PNR_DIR)/flow.log" >&2; exit 1; \
	fi; \
	echo "pnr: the flow finished in $$(cat $(PNR_DIR)/flow_seconds) s"

# Sign-off of the selected block's last layout, without running the flow
pnr-report:
	$(call check_build,pnr)
	@command -v $(ROUTER) >/dev/null 2>&1 || { echo "pnr: $(ROUTER) is not on PATH" >&2; exit 1; }
	@$(PNR_SIGNOFF)
