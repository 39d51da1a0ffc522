# Cuyuni-WS build and test targets

include tools/tools.mk

BUILD ?= build
NPROC := $(shell nproc)
TOP := cws_top

# Builds: defines and file lists. Each build is checked at the full, layout
# and proof sizes, and as synthesis reads it, with the ASAP7 macros.
DEFINES_full :=
DEFINES_layout := +define+CWS_SIZE_LAYOUT
DEFINES_proof := +define+CWS_SIZE_PROOF
DEFINES_full_macros := +define+CWS_ASAP7_MACROS
DEFINES_layout_macros := +define+CWS_SIZE_LAYOUT +define+CWS_ASAP7_MACROS
MACRO_LIST := rtl/cws_macros.f
LABEL_full := full size
LABEL_layout := layout size
LABEL_proof := proof size
LABEL_full_macros := full size with the ASAP7 macros
LABEL_layout_macros := layout size with the ASAP7 macros
LINT_SIZES := full layout proof
ELAB_SIZES := full full_macros layout_macros

# The matrix-multiply-accumulate unit is defined at 32 and 16 lanes only,
# and it has no macros, so it is checked at those two sizes alone.
LINT_SIZES_mma := full layout
ELAB_SIZES_mma := full layout
lint_sizes = $(or $(LINT_SIZES_$(1)),$(LINT_SIZES))
elab_sizes = $(or $(ELAB_SIZES_$(1)),$(ELAB_SIZES))

# The two divergence builds of the issue stage, and the load-store and
# matrix-multiply-accumulate units, which build alone. slang takes an enum
# parameter only by its name.
DIV_BUILDS := stack barrier
BUILDS := $(DIV_BUILDS) lsu mma
FILES_stack := rtl/cws_stack.f
FILES_barrier := rtl/cws_barrier.f
FILES_lsu := rtl/cws_lsu.f
FILES_mma := rtl/cws_mma.f
TOP_stack := $(TOP)
TOP_barrier := $(TOP)
TOP_lsu := cws_lsu
TOP_mma := cws_mma
PARAM_lsu :=
PARAM_SLANG_lsu :=
PARAM_mma :=
PARAM_SLANG_mma :=
PARAM_stack :=
PARAM_barrier := -GDIVERGENCE=1
PARAM_SLANG_stack :=
PARAM_SLANG_barrier := -GDIVERGENCE=cws_pkg::DIV_BARRIER
files_of = $(if $(findstring macros,$(2)),$(MACRO_LIST)) $(FILES_$(1))

# Lint waivers, one a line, each with its reason
define VERILATOR_WAIVERS
`verilator_config
// The package serves both builds and every size, so each build leaves some of its constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/cws_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/lsu/cws_lsu_pkg.sv"
// The unit reads its counters as offsets from the first counter's address, so the other counter addresses go unused.
lint_off -rule UNUSEDPARAM -file "*rtl/mma/cws_mma_pkg.sv"
// The opcode decode function reads only the reserved and slice fields of the opcode record.
lint_off -rule UNUSEDSIGNAL -file "*rtl/mma/cws_mma_pkg.sv" -match "*function variable*'op'*"
endef
export VERILATOR_WAIVERS
WAIVER_FILE := $(BUILD)/lint/waivers.vlt
# A cast to a named width is kept even where, at some size, the value already has that width.
SLANG_WAIVERS := -Wno-useless-cast
# A unique case keeps its default arm, so unused encodings still give known outputs in synthesis.
SLANG_WAIVERS += -Wno-case-redundant-default

verilator_lint = $(VERILATOR) $(VERILATOR_LINT_FLAGS) $(WAIVER_FILE) $(1) $(addprefix -f ,$(2)) --top-module $(3)
slang_lint = $(SLANG) $(SLANG_FLAGS) $(SLANG_WAIVERS) -q $(1) $(addprefix -f ,$(2)) --top $(3)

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
include model/model.mk

.PHONY: ci lint elab test check-tools

# Every target runs, so one CI run reports every failure. The targets run
# one after another: the proofs have time limits and the long simulator
# runs of the mutants take up to 12 GB, so neither shares the machine with
# the test builds.
CI_TARGETS := lint elab test formal mutants coverage

ci:
	@status=0; \
	for target in $(CI_TARGETS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target; then verdict=passed; else verdict=FAILED; status=1; fi; \
	  echo "ci: $$target $$verdict after $$(( $$(date +%s) - start )) s"; \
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
	$(foreach build,$(BUILDS),$(foreach size,$(call lint_sizes,$(build)), \
	  echo "lint: $(build) build, $(LABEL_$(size))"; \
	  $(call verilator_lint,$(DEFINES_$(size)) $(PARAM_$(build)),$(FILES_$(build)),$(TOP_$(build))) || status=1; \
	  $(call slang_lint,$(DEFINES_$(size)) $(PARAM_SLANG_$(build)),$(FILES_$(build)),$(TOP_$(build))) || status=1;)) \
	if [ $$status -ne 0 ]; then echo "lint: FAILED"; exit 1; fi; \
	echo "lint: passed"

elab:
	$(call need,$(TOOLS_ELAB))
	@status=0; \
	$(foreach build,$(BUILDS),$(foreach size,$(call elab_sizes,$(build)), \
	  echo "elab: $(build) build, $(LABEL_$(size))"; \
	  $(call SYNTH_LINT,$(TOP_$(build)),$(call files_of,$(build),$(size)),$(DEFINES_$(size)) $(PARAM_$(build))) || status=1;)) \
	if [ $$status -ne 0 ]; then echo "elab: FAILED"; exit 1; fi; \
	echo "elab: passed"

# One runner builds and runs every testbench on TEST_JOBS cores, with
# BUILD_JOBS compile jobs a Verilator build, and ends with a line "N passed,
# N failed". Both follow the core count: eight cores build two models at
# once with four jobs each, and two cores build one at a time with both. The
# runner also keeps the builds at once within the memory, since a top-level
# model's build peaks at about 9 GB with four jobs.
TEST_JOBS ?= $(NPROC)
BUILD_JOBS ?= $(shell n=$(NPROC); echo $$((n < 4 ? n : 4)))

test:
	$(call need,$(TOOLS_TEST))
	@mkdir -p $(BUILD)/test
	@BUILD_DIR=$(BUILD)/test JOBS=$(TEST_JOBS) BUILD_JOBS=$(BUILD_JOBS) \
	  VERILATOR_BUILD='$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(COVERAGE_FLAGS)' \
	  VERILATOR_RUN='$(call VERILATOR_RUN,{seed})' \
	  SIM_TEST='$(call SIM_TEST,{files},{top},{seed})' \
	  dv/run_tests.sh
