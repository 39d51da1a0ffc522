# Cuyuni-WS build and test targets

include tools/tools.mk

BUILD ?= build
NPROC := $(shell nproc)
TOP := cws_top

# Builds: defines and file lists. The stack build is checked at the full,
# layout and proof sizes, and as synthesis reads it, with the ASAP7 macros.
DEFINES_full :=
DEFINES_layout := +define+CWS_SIZE_LAYOUT
DEFINES_proof := +define+CWS_SIZE_PROOF
DEFINES_full_macros := +define+CWS_ASAP7_MACROS
DEFINES_layout_macros := +define+CWS_SIZE_LAYOUT +define+CWS_ASAP7_MACROS
STACK_FILES := rtl/cws_stack.f
MACRO_FILES := rtl/cws_macros.f rtl/cws_stack.f
FILES_full := $(STACK_FILES)
FILES_layout := $(STACK_FILES)
FILES_proof := $(STACK_FILES)
FILES_full_macros := $(MACRO_FILES)
FILES_layout_macros := $(MACRO_FILES)
LABEL_full := full size
LABEL_layout := layout size
LABEL_proof := proof size
LABEL_full_macros := full size with the ASAP7 macros
LABEL_layout_macros := layout size with the ASAP7 macros
LINT_BUILDS := full layout proof
ELAB_BUILDS := full full_macros layout_macros

# The barrier build is not available yet. Its file list turns its checks on.
BARRIER_FILES := rtl/cws_barrier.f
BARRIER_MISSING = the barrier build is not available yet ($(BARRIER_FILES) does not exist)
# slang takes an enum parameter only by its name.
BARRIER_PARAM := -GDIVERGENCE=1
BARRIER_PARAM_SLANG := -GDIVERGENCE=cws_pkg::DIV_BARRIER

# Lint waivers, one a line, each with its reason
define VERILATOR_WAIVERS
`verilator_config
// The package serves both builds and every size, so each build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cws_pkg.sv"
endef
export VERILATOR_WAIVERS
WAIVER_FILE := $(BUILD)/lint/waivers.vlt
# A cast to a named width is kept even where, at some size, the value already has that width.
SLANG_WAIVERS := -Wno-useless-cast
# A unique case keeps its default arm, so unused encodings still give known outputs in synthesis.
SLANG_WAIVERS += -Wno-case-redundant-default

verilator_lint = $(VERILATOR) $(VERILATOR_LINT_FLAGS) $(WAIVER_FILE) $(1) $(addprefix -f ,$(2)) --top-module $(TOP)
slang_lint = $(SLANG) $(SLANG_FLAGS) $(SLANG_WAIVERS) -q $(1) $(addprefix -f ,$(2)) --top $(TOP)

# Fails with a clear message when a command is not installed
need = @for tool in $(1); do \
  command -v $$tool >/dev/null 2>&1 || { echo "error: $$tool is not installed or not on PATH" >&2; exit 1; }; \
done

include tools/synth.mk
include formal/formal.mk
include mutants/mutants.mk
include mutants/proof_strength.mk
include coverage/coverage.mk
include tools/gate.mk
include tools/pnr.mk

.PHONY: ci lint elab test check-tools

# Every target runs, so one CI run reports every failure.
ci:
	@status=0; \
	for target in lint elab test formal mutants coverage; do \
	  $(MAKE) --no-print-directory $$target || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "ci: FAILED"; exit 1; fi; \
	echo "ci: passed"

check-tools:
	$(call need,$(TOOLS_ALL))
	@echo "check-tools: every tool was found"

lint:
	$(call need,$(TOOLS_LINT))
	@mkdir -p $(BUILD)/lint
	@printf '%s\n' "$$VERILATOR_WAIVERS" >$(WAIVER_FILE)
	@status=0; \
	$(foreach build,$(LINT_BUILDS), \
	  echo "lint: stack build, $(LABEL_$(build))"; \
	  $(call verilator_lint,$(DEFINES_$(build)),$(FILES_$(build))) || status=1; \
	  $(call slang_lint,$(DEFINES_$(build)),$(FILES_$(build))) || status=1;) \
	if [ -f $(BARRIER_FILES) ]; then \
	  echo "lint: barrier build, full size"; \
	  $(call verilator_lint,$(BARRIER_PARAM),$(BARRIER_FILES)) || status=1; \
	  $(call slang_lint,$(BARRIER_PARAM_SLANG),$(BARRIER_FILES)) || status=1; \
	else \
	  echo "lint: $(BARRIER_MISSING), so it was not linted"; \
	fi; \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; exit 1; fi; \
	echo "lint: passed"

elab:
	$(call need,$(TOOLS_ELAB))
	@status=0; \
	$(foreach build,$(ELAB_BUILDS), \
	  echo "elab: stack build, $(LABEL_$(build))"; \
	  $(call SYNTH_LINT,$(TOP),$(FILES_$(build)),$(DEFINES_$(build))) || status=1;) \
	if [ -f $(BARRIER_FILES) ]; then \
	  echo "elab: barrier build, full size"; \
	  $(call SYNTH_LINT,$(TOP),$(BARRIER_FILES),$(BARRIER_PARAM)) || status=1; \
	else \
	  echo "elab: $(BARRIER_MISSING), so it was not checked"; \
	fi; \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; \
	echo "elab: passed"

test:
	$(call need,$(TOOLS_TEST))
	@BUILD_DIR=$(BUILD)/test JOBS=$(NPROC) \
	  VERILATOR_BUILD='$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j $(NPROC)' \
	  VERILATOR_RUN='$(call VERILATOR_RUN,{seed})' \
	  SIM_TEST='$(call SIM_TEST,{files},{top},{seed})' \
	  dv/run_tests.sh
