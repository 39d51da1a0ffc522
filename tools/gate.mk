# Checks of the synthesized netlist of the selected build: equivalence with
# the RTL (make equivalence) and simulation of the netlist (make gatesim)

GATE_DIR = $(or $(BUILD),build)/gate
GATE_TOP := $(SYNTH_TOP)
GATE_CLOCKS := i_clk

# Netlists that are proved. The layout and full sizes are synthesized again
# with their stages. routed is the netlist of the last make pnr of the build,
# checked with the hints of the layout-size run, since the checker verifies
# its own certificate whatever the hints.
EQCHECK_SIZES ?= layout full routed
EQCHECK_ROUTED = $(PNR_DIR)/results/asap7/$(GATE_TOP)/base/6_final.v
EQCHECK_BUDGET_S ?= 3600
# Threads of the checker; empty leaves the checker's own default
EQCHECK_THREADS ?=
EQCHECK_SCRIPT := tools/eqcheck_run.sh
# Netlists synthesized for the proofs, the layout size also for the routed one's hints
EQCHECK_NETLIST_SIZES = $(sort $(filter-out routed,$(EQCHECK_SIZES)) $(if $(filter routed,$(EQCHECK_SIZES)),layout))

# Size that is simulated, its test and seed
GATESIM_SIZE ?= layout
GATESIM_TEST_top := smoke
GATESIM_TEST_lsu := lsu_smoke
GATESIM_TEST_mma := mma_smoke
GATESIM_TEST ?= $(GATESIM_TEST_$(BLOCK))
GATESIM_SEED ?= 1
GATESIM_TIMEOUT_S ?= 3600

# ASAP7 cell models, the kit's own, and the RAM macro models
ASAP7_CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_MODELS := \
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v
GATE_MACRO_MODELS := rtl/cws_macros.f
GATE_SHELL := dv/gate/cws_top_gate.sv

# Testbench, its top and the reset check of each block. The load-store
# unit's netlist keeps its name, since its testbench sets no parameter, and
# its ports read the unit's package.
GATESIM_TB_FILES_top := dv/tb/files.f
GATESIM_TB_FILES_lsu := dv/lsu/files.f
GATESIM_TB_FILES_mma := dv/mma/files.f
GATESIM_TB_TOP_top := tb_top
GATESIM_TB_TOP_lsu := tb_lsu
GATESIM_TB_TOP_mma := tb_mma
GATE_RESET_TB_top := dv/gate/tb_gate_reset.sv
GATE_RESET_TB_lsu := dv/gate/tb_lsu_gate_reset.sv
GATE_RESET_TB_mma := dv/gate/tb_mma_gate_reset.sv
GATE_RESET_TOP_top := tb_gate_reset
GATE_RESET_TOP_lsu := tb_lsu_gate_reset
GATE_RESET_TOP_mma := tb_mma_gate_reset
GATE_PACKAGES_top := rtl/cws_pkg.sv $(GATE_SHELL)
GATE_PACKAGES_lsu := rtl/cws_pkg.sv rtl/lsu/cws_lsu_pkg.sv
GATE_PACKAGES_mma := rtl/cws_pkg.sv rtl/mma/cws_mma_pkg.sv
GATE_RESET_TB := $(GATE_RESET_TB_$(BLOCK))

# Four states from unknown: no random start values, timing off
GATESIM_FLAGS := -nospecify

# Netlist of one size with its stages, built again when a source changes.
# Each build has its own folders, such as layout and layout-barrier.
GATE_SOURCES = $(shell cat $(SYNTH_FILE_LIST) 2>/dev/null) $(wildcard $(SYNTH_FILE_LIST)) $(SYNTH_SCRIPT) $(SYNTH_SDC)
gate_work = $(GATE_DIR)/$(1)$(BUILD_TAG)

$(call gate_work,%)/synth/$(GATE_TOP).v: $(GATE_SOURCES)
	@$(MAKE) --no-print-directory synth SYNTH_SIZE=$* BLOCK=$(BLOCK) DIVERGENCE=$(DIVERGENCE) SYNTH_SETUP_CHECK=0 \
	  SYNTH_DIR=$(call gate_work,$*)/synth SYNTH_STAGES=$(call gate_work,$*)/synth/stages

.PHONY: equivalence gatesim

equivalence: $(if $(BUILD_ERROR),,$(foreach size,$(EQCHECK_NETLIST_SIZES),$(call gate_work,$(size))/synth/$(GATE_TOP).v))
	$(call check_build,eqcheck)
	$(call need,$(SYNTHESIS) $(EQUIVALENCE))
	@status=0; \
	for size in $(EQCHECK_SIZES); do \
	  echo "eqcheck: $(SYNTH_BUILD_NAME), $$size size"; \
	  case $$size in \
	    full) defines='$(SYNTH_DEFINES_full)' ;; \
	    layout) defines='$(SYNTH_DEFINES_layout)' ;; \
	    routed) defines='$(SYNTH_DEFINES_layout)'; \
	      if [ ! -f $(EQCHECK_ROUTED) ]; then \
	        echo "eqcheck: no routed netlist $(EQCHECK_ROUTED), run make pnr first" >&2; status=1; continue; \
	      fi; \
	      rm -rf $(GATE_DIR)/routed$(BUILD_TAG) && mkdir -p $(GATE_DIR)/routed$(BUILD_TAG)/synth && \
	      cp $(EQCHECK_ROUTED) $(GATE_DIR)/routed$(BUILD_TAG)/synth/$(GATE_TOP).v && \
	      cp -r $(call gate_work,layout)/synth/stages $(GATE_DIR)/routed$(BUILD_TAG)/synth/ ;; \
	    *) echo "eqcheck: unknown size $$size" >&2; status=1; continue ;; \
	  esac; \
	  SYNTHESIS='$(SYNTHESIS)' EQUIVALENCE='$(EQUIVALENCE)' EQ_TOP='$(GATE_TOP)' \
	  EQ_FILE_LIST='$(SYNTH_FILE_LIST)' EQ_PARAMETERS='$(SYNTH_PARAMETERS)' \
	  EQ_DEFINES="$$defines" EQ_LIBS='$(SYNTH_LIBS)' \
	  EQ_MACRO_LIBS='$(addprefix $(ASAP7_LIB_DIR)/,$(SYNTH_MACRO_LIBS))' \
	  EQ_CLOCKS='$(GATE_CLOCKS)' EQ_BUDGET_S='$(EQCHECK_BUDGET_S)' EQ_THREADS='$(EQCHECK_THREADS)' \
	    bash $(EQCHECK_SCRIPT) $(GATE_DIR)/$$size$(BUILD_TAG) || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "eqcheck: FAILED"; exit 1; fi; \
	echo "eqcheck: passed"

# The netlist's top is renamed so that the shell, which takes the testbench's
# parameter, can stand in for it. The shell is told which build the netlist
# holds and refuses a testbench that asks for the other.
GATESIM_DIR = $(GATE_DIR)/gatesim$(BUILD_TAG)
GATESIM_NETLIST = $(call gate_work,$(GATESIM_SIZE))/synth/$(GATE_TOP).v
GATESIM_DIVERGENCE_stack := DIV_STACK
GATESIM_DIVERGENCE_barrier := DIV_BARRIER
# The testbench picks its build by a define of its own, as make test gives it
GATESIM_TB_DEFINES_stack :=
GATESIM_TB_DEFINES_barrier := +define+CWS_DIV_BARRIER
GATESIM_BLOCK_DEFINES_top = +define+CWS_NETLIST_DIVERGENCE=$(GATESIM_DIVERGENCE_$(DIVERGENCE)) \
  $(GATESIM_TB_DEFINES_$(DIVERGENCE))
GATESIM_BLOCK_DEFINES_lsu :=
GATESIM_BLOCK_DEFINES_mma :=
GATESIM_DEFINES = $(addprefix +define+,$(SYNTH_DEFINES_$(GATESIM_SIZE))) $(GATESIM_BLOCK_DEFINES_$(BLOCK))
# The issue stage's netlist is renamed for its shell
GATESIM_NETLIST_NAME_top := $(GATE_TOP)_netlist
GATESIM_NETLIST_NAME_lsu := $(GATE_TOP)
GATESIM_NETLIST_NAME_mma := $(GATE_TOP)_netlist

# The MMA testbench runs a second unit with 4-bit counters beside the one of
# the package's default width. That unit gets a netlist of its own,
# synthesized with COUNTER_W=4, and a shell generated by gate_shell.sh
# stands in for cws_mma and instances one netlist or the other by the
# parameter.
GATESIM_VARIANT_PARAMETER_mma := COUNTER_W
GATESIM_VARIANT_DEFAULT_mma := cws_mma_pkg::MMA_COUNTER_W
GATESIM_VARIANT_VALUES_mma := 4
GATESIM_VARIANT_VALUES = $(GATESIM_VARIANT_VALUES_$(BLOCK))
GATESIM_VARIANT_PARAMETER = $(GATESIM_VARIANT_PARAMETER_$(BLOCK))
GATESIM_SHELL_SCRIPT := tools/gate_shell.sh
gatesim_variant_dir = $(GATE_DIR)/$(GATESIM_SIZE)$(BUILD_TAG)-$(GATESIM_VARIANT_PARAMETER)-$(1)
GATESIM_VARIANT_NETLISTS = $(foreach value,$(GATESIM_VARIANT_VALUES),$(call gatesim_variant_dir,$(value))/synth/$(GATE_TOP).v)

$(GATESIM_VARIANT_NETLISTS): $(call gatesim_variant_dir,%)/synth/$(GATE_TOP).v: $(GATE_SOURCES)
	@$(MAKE) --no-print-directory synth SYNTH_SIZE=$(GATESIM_SIZE) BLOCK=$(BLOCK) DIVERGENCE=$(DIVERGENCE) SYNTH_SETUP_CHECK=0 \
	  SYNTH_PARAMETERS=$(GATESIM_VARIANT_PARAMETER)=$* SYNTH_DIR=$(call gatesim_variant_dir,$*)/synth


gatesim: $(if $(BUILD_ERROR),,$(GATESIM_NETLIST) $(GATESIM_VARIANT_NETLISTS))
	$(call check_build,gatesim)
	$(call need,$(SIMULATOR))
	@[ -n "$(SYNTH_DEFINES_$(GATESIM_SIZE))" ] || { echo "gatesim: unknown size $(GATESIM_SIZE)" >&2; exit 1; }
	@for model in $(addprefix $(ASAP7_CELL_MODEL_DIR)/,$(GATE_CELL_MODELS)); do \
	  [ -f $$model ] || { echo "gatesim: cell model $$model not found (is FLOW_HOME set?)" >&2; exit 1; }; \
	done
	@[ -f $(GATESIM_TB_FILES_$(BLOCK)) ] || { echo "gatesim: no testbench file list $(GATESIM_TB_FILES_$(BLOCK))" >&2; exit 1; }
	@[ -f $(GATE_RESET_TB) ] || { echo "gatesim: no reset check $(GATE_RESET_TB)" >&2; exit 1; }
	@rm -rf $(GATESIM_DIR) && mkdir -p $(GATESIM_DIR)
	@sed 's/^module $(GATE_TOP)(/module $(GATESIM_NETLIST_NAME_$(BLOCK))(/' $(GATESIM_NETLIST) >$(GATESIM_DIR)/netlist.v
	@grep -q '^module $(GATESIM_NETLIST_NAME_$(BLOCK))(' $(GATESIM_DIR)/netlist.v \
	  || { echo "gatesim: no module $(GATE_TOP) in $(GATESIM_NETLIST)" >&2; exit 1; }
	@{ printf '%s\n' $(addprefix $(ASAP7_CELL_MODEL_DIR)/,$(GATE_CELL_MODELS)); \
	  echo '-f $(GATE_MACRO_MODELS)'; \
	  printf '%s\n' $(GATE_PACKAGES_$(BLOCK)); \
	  echo '$(GATESIM_DIR)/netlist.v'; } >$(GATESIM_DIR)/gate.f
	@for value in $(GATESIM_VARIANT_VALUES); do \
	  sed "s/^module $(GATE_TOP)(/module $(GATE_TOP)_netlist_$$value(/" $(call gatesim_variant_dir,)$$value/synth/$(GATE_TOP).v \
	    >$(GATESIM_DIR)/netlist_$$value.v; \
	  grep -q "^module $(GATE_TOP)_netlist_$$value(" $(GATESIM_DIR)/netlist_$$value.v \
	    || { echo "gatesim: no module $(GATE_TOP) in the $(GATESIM_VARIANT_PARAMETER)=$$value netlist" >&2; exit 1; }; \
	  echo "$(GATESIM_DIR)/netlist_$$value.v" >>$(GATESIM_DIR)/gate.f; \
	done
	@$(if $(GATESIM_VARIANT_VALUES), \
	  bash $(GATESIM_SHELL_SCRIPT) $(GATESIM_NETLIST) $(GATE_TOP) $(GATESIM_VARIANT_PARAMETER) \
	    $(GATESIM_VARIANT_DEFAULT_$(BLOCK)) $(GATESIM_VARIANT_DEFAULT_$(BLOCK))=$(GATE_TOP)_netlist \
	    $(foreach value,$(GATESIM_VARIANT_VALUES),$(value)=$(GATE_TOP)_netlist_$(value)) >$(GATESIM_DIR)/shell.sv \
	  && echo "$(GATESIM_DIR)/shell.sv" >>$(GATESIM_DIR)/gate.f, \
	  true)
	@status=0; \
	echo "gatesim: test $(GATESIM_TEST) on the $(SYNTH_BUILD_NAME)'s $(GATESIM_SIZE) netlist"; \
	start=$$(date +%s); \
	timeout $(GATESIM_TIMEOUT_S) $(SIMULATOR) sim $(GATESIM_FLAGS) $(GATESIM_DEFINES) -f $(GATESIM_DIR)/gate.f -f $(GATESIM_TB_FILES_$(BLOCK)) \
	  --top $(GATESIM_TB_TOP_$(BLOCK)) --seed $(GATESIM_SEED) +test=$(GATESIM_TEST) +seed=$(GATESIM_SEED) \
	  >$(GATESIM_DIR)/test.log 2>&1; \
	result=$$?; \
	if [ $$result -eq 0 ] && grep -q '^PASS: $(GATESIM_TEST)' $(GATESIM_DIR)/test.log; then \
	  echo "gatesim: PASS $(GATESIM_TEST) in $$(( $$(date +%s) - start )) s"; \
	else \
	  tail -n 20 $(GATESIM_DIR)/test.log; \
	  echo "gatesim: FAIL $(GATESIM_TEST) (exit $$result), see $(GATESIM_DIR)/test.log"; status=1; \
	fi; \
	echo "gatesim: control outputs after reset from unknown state"; \
	start=$$(date +%s); \
	timeout $(GATESIM_TIMEOUT_S) $(SIMULATOR) sim $(GATESIM_FLAGS) $(GATESIM_DEFINES) -f $(GATESIM_DIR)/gate.f $(GATE_RESET_TB) \
	  --top $(GATE_RESET_TOP_$(BLOCK)) --seed $(GATESIM_SEED) >$(GATESIM_DIR)/reset.log 2>&1; \
	result=$$?; \
	if [ $$result -eq 0 ] && grep -q '^PASS: gate reset' $(GATESIM_DIR)/reset.log; then \
	  echo "gatesim: PASS reset in $$(( $$(date +%s) - start )) s"; \
	else \
	  tail -n 20 $(GATESIM_DIR)/reset.log; \
	  echo "gatesim: FAIL reset (exit $$result), see $(GATESIM_DIR)/reset.log"; status=1; \
	fi; \
	if [ $$status -ne 0 ]; then echo "gatesim: FAILED"; exit 1; fi; \
	echo "gatesim: passed"
