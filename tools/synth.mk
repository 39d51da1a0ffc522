# Synthesis and timing on ASAP7 (make synth)

SYNTH_SCRIPT := tools/synth.tcl
SYNTH_REPORT := tools/synth_report.sh

# Plain make synth and make pnr run every block in turn. A BLOCK or
# DIVERGENCE from the command line or the environment selects one block.
EVERY_BLOCK := $(and $(filter undefined,$(origin BLOCK)),$(filter undefined,$(origin DIVERGENCE)))
BLOCK_RUNS := stack barrier lsu mma
BLOCK_RUN_ARGUMENTS_stack := BLOCK=top DIVERGENCE=stack
BLOCK_RUN_ARGUMENTS_barrier := BLOCK=top DIVERGENCE=barrier
BLOCK_RUN_ARGUMENTS_lsu := BLOCK=lsu
BLOCK_RUN_ARGUMENTS_mma := BLOCK=mma
BLOCK_RUN_TAG_stack :=
BLOCK_RUN_TAG_barrier := -barrier
BLOCK_RUN_TAG_lsu := -lsu
BLOCK_RUN_TAG_mma := -mma

# Build: DIVERGENCE=stack (the default) or barrier. Each build has its own
# file list, top parameter and build folders, for synthesis, layout and the
# netlist checks alike.
DIVERGENCE ?= stack
SYNTH_FILE_LIST_stack := rtl/cws_stack.f
SYNTH_FILE_LIST_barrier := rtl/cws_barrier.f
SYNTH_PARAMETERS_stack := DIVERGENCE=0
SYNTH_PARAMETERS_barrier := DIVERGENCE=1
BUILD_TAG_stack :=
BUILD_TAG_barrier := -barrier
BUILD_TAG := $(BUILD_TAG_$(DIVERGENCE))

# Block: BLOCK=top (the issue stage, the default), BLOCK=lsu (the
# load-store unit alone) or BLOCK=mma (the matrix-multiply-accumulate unit
# alone). A companion unit has its own file list and constraints and its own
# folders, such as build/synth/full-lsu. DIVERGENCE does not apply to them.
BLOCK ?= top
SYNTH_BUILD_NAME_top = $(DIVERGENCE) build
SYNTH_BUILD_NAME_lsu = load-store unit
SYNTH_BUILD_NAME_mma = matrix-multiply-accumulate unit
SYNTH_BUILD_NAME = $(SYNTH_BUILD_NAME_$(BLOCK))

# Design and size: SYNTH_SIZE=layout gives the reduced layout size
SYNTH_TOP ?= cws_top
SYNTH_FILE_LIST ?= $(SYNTH_FILE_LIST_$(DIVERGENCE))
SYNTH_PARAMETERS ?= $(SYNTH_PARAMETERS_$(DIVERGENCE))
SYNTH_SDC ?= syn/constraints.sdc
SYNTH_RESET ?= i_rst_n
SYNTH_SIZE ?= full
SYNTH_DEFINES_full := CWS_ASAP7_MACROS
SYNTH_DEFINES_layout := CWS_ASAP7_MACROS CWS_SIZE_LAYOUT
SYNTH_REPORT_BLOCK := top
# Worst setup slack that a full check asks for, in ps: the architecture's
# 10% of the 2,500 ps period, for either block
SYNTH_SETUP_MARGIN := 250
# Stated clock in ps (400 MHz). The layout report checks the period of the
# routed design's clock against this figure, not against its own SDC.
SYNTH_CLOCK_PERIOD := 2500
# Period that the netlist is built for, in ps: the period less the setup
# uncertainty, the margin and the flops' setup time (about 30 ps at the slow
# corner). The synthesis meets this period with a path's arrival, while the
# report's slack also pays the setup time. At the constraints' own clock it
# trades every picosecond past zero for area and leaves no margin.
SYNTH_BUILD_PERIOD := 2120

ifneq ($(filter lsu mma,$(BLOCK)),)
SYNTH_TOP := cws_$(BLOCK)
SYNTH_FILE_LIST := rtl/cws_$(BLOCK).f
SYNTH_PARAMETERS :=
SYNTH_SDC := syn/$(BLOCK)_constraints.sdc
SYNTH_REPORT_BLOCK := $(BLOCK)
BUILD_TAG := -$(BLOCK)
endif

SYNTH_DIR = build/synth/$(SYNTH_SIZE)$(BUILD_TAG)

# Unknown build or missing file list, checked first by every target of a build
BUILD_ERROR_top := $(strip \
  $(if $(and $(filter 1,$(words $(DIVERGENCE))),$(filter stack barrier,$(DIVERGENCE))), \
    $(if $(wildcard $(SYNTH_FILE_LIST)),, \
      the $(DIVERGENCE) build is not available ($(SYNTH_FILE_LIST) does not exist)), \
    unknown build DIVERGENCE='$(DIVERGENCE)' (stack or barrier)))
BUILD_ERROR_unit := $(if $(wildcard $(SYNTH_FILE_LIST)),, \
  the $(SYNTH_BUILD_NAME) is not available ($(SYNTH_FILE_LIST) does not exist))
BUILD_ERROR_lsu = $(BUILD_ERROR_unit)
BUILD_ERROR_mma = $(BUILD_ERROR_unit)
BUILD_ERROR := $(strip $(if $(and $(filter 1,$(words $(BLOCK))),$(filter top lsu mma,$(BLOCK))), \
  $(BUILD_ERROR_$(BLOCK)), unknown block BLOCK='$(BLOCK)' (top, lsu or mma)))
check_build = @$(if $(BUILD_ERROR),echo "$(1): $(BUILD_ERROR)" >&2; exit 1,true)

# Slow corner of the platform, RVT, macros last
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# RAM macros that either build may place, one a line
SYNTH_MACROS := fakeram7_128x64
SYNTH_MACROS += fakeram7_256x32
SYNTH_MACROS += fakeram7_64x256
# The load-store unit's L1 data array; the issue stage's runs do not read it
ifeq ($(BLOCK),lsu)
SYNTH_MACROS += fakeram7_256x256
endif
SYNTH_MACRO_LIBS = $(addsuffix .lib,$(SYNTH_MACROS))
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS))
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS ?= $(shell nproc)
SYNTH_EFFORT ?= 2
SYNTH_PATH_COUNT ?= 20

# Folder for the inner stages that guide the equivalence check; empty writes none
SYNTH_STAGES ?=

# Negative setup slack fails the run. The layout and the netlist checks
# build their netlists with 0 here, because the layout times its netlist
# again at both corners and the checks do not depend on timing.
SYNTH_SETUP_CHECK ?= 1

.PHONY: synth

ifneq ($(EVERY_BLOCK),)

# Every block in its own folder, each run to the end whatever the others
# give. A SYNTH_DIR from the command line gets one folder a block below it.
synth_run_dir = $(if $(filter command line,$(origin SYNTH_DIR)),$(SYNTH_DIR)/$(1),build/synth/$(SYNTH_SIZE)$(BLOCK_RUN_TAG_$(1)))

synth:
	@status=0; summary=; \
	$(foreach run,$(BLOCK_RUNS), \
	  start=$$(date +%s); \
	  rm -f $(call synth_run_dir,$(run))/paths.txt; \
	  if $(MAKE) --no-print-directory synth $(BLOCK_RUN_ARGUMENTS_$(run)) SYNTH_DIR=$(call synth_run_dir,$(run)); \
	  then verdict=passed; else verdict=FAILED; status=1; fi; \
	  worst=$$(awk '/^Endpoint / { print $$NF; exit }' $(call synth_run_dir,$(run))/paths.txt 2>/dev/null); \
	  summary="$$summary$$(printf '\n  %-8s worst setup slack %9s ps  %-7s %5d s' \
	    $(run) "$${worst:-?}" $$verdict $$(( $$(date +%s) - start )))"; \
	  echo;) \
	echo "synth: every block, $(SYNTH_SIZE) size, at least $(SYNTH_SETUP_MARGIN) ps of setup slack"; \
	printf '%s\n' "$${summary#?}"; \
	if [ $$status -ne 0 ]; then echo "synth: FAILED"; exit 1; fi; \
	echo "synth: passed"

else

synth:
	$(call check_build,synth)
	@command -v $(SYNTHESIS) >/dev/null 2>&1 || { echo "synth: $(SYNTHESIS) is not on PATH" >&2; exit 1; }
	@[ -n "$(SYNTH_DEFINES_$(SYNTH_SIZE))" ] || { echo "synth: unknown size '$(SYNTH_SIZE)' (full or layout)" >&2; exit 1; }
	@for lib in $(SYNTH_LIBS); do \
	  [ -f $$lib ] || { echo "synth: library $$lib not found (is FLOW_HOME set?)" >&2; exit 1; }; \
	done
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "synth: $(SYNTH_BUILD_NAME), $(SYNTH_SIZE) size, log in $(SYNTH_DIR)/synth.log"
	@start=$$(date +%s); \
	SYNTH_TOP='$(SYNTH_TOP)' SYNTH_FILE_LIST='$(SYNTH_FILE_LIST)' \
	SYNTH_PARAMETERS='$(SYNTH_PARAMETERS)' SYNTH_DEFINES='$(SYNTH_DEFINES_$(SYNTH_SIZE))' SYNTH_LIBS='$(SYNTH_LIBS)' \
	SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_SDC='$(SYNTH_SDC)' SYNTH_RESET='$(SYNTH_RESET)' \
	SYNTH_THREADS='$(SYNTH_THREADS)' SYNTH_EFFORT='$(SYNTH_EFFORT)' \
	SYNTH_PATH_COUNT='$(SYNTH_PATH_COUNT)' SYNTH_OUT='$(SYNTH_DIR)' SYNTH_STAGES='$(SYNTH_STAGES)' \
	SYNTH_BUILD_PERIOD='$(SYNTH_BUILD_PERIOD)' SYNTH_SETUP_MARGIN='$(SYNTH_SETUP_MARGIN)' \
	SYNTH_REPORT_BLOCK='$(SYNTH_REPORT_BLOCK)' \
	  $(SYNTHESIS) --run-record $(SYNTH_DIR)/run.json $(SYNTH_SCRIPT) >$(SYNTH_DIR)/synth.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/synth.log >&2; echo "synth: FAILED, see $(SYNTH_DIR)/synth.log" >&2; exit 1; }; \
	bash $(SYNTH_REPORT) $(SYNTH_DIR) $(SYNTH_DIR)/synth.log $$(( $$(date +%s) - start )) $(SYNTH_SETUP_CHECK) \
	  $(SYNTH_REPORT_BLOCK) $(SYNTH_SETUP_MARGIN)

endif
