# Tool commands and options, included by the top-level Makefile

# Open tools
VERILATOR ?= verilator
VERILATOR_LINT_FLAGS ?= --lint-only -Wall --quiet-stats
# The models' fast path is compiled with -Og in place of Verilator's -Os.
# A file of the top-level model then compiles in 48 s in place of 82 s, and
# the long tests take about 12% more user time.
# Verilator would join the C++ files into one file a compile job, and the
# largest of those then takes most of the build alone while the other jobs
# sit idle. --output-groups 0 compiles each file by itself.
VERILATOR_SIM_FLAGS ?= --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique -MAKEFLAGS OPT_FAST=-Og --output-groups 0
# Run-time options of a Verilator test binary, $(1) seed
VERILATOR_RUN = +verilator+seed+$(1) +verilator+rand+reset+2

SLANG ?= slang
SLANG_FLAGS ?= -Wextra -Werror

# Simulator (Poppy)
SIMULATOR ?= poppy
# Compile and run one test: $(1) file list, $(2) top, $(3) seed
SIM_TEST = $(SIMULATOR) sim -f $(1) --top $(2) --seed $(3)

# Synthesis (gatesyn)
SYNTHESIS ?= gatesyn
# Elaboration check: $(1) top, $(2) file lists, $(3) defines.
# Without --rules chip and --no-latches the tool lets latches, loops and
# undriven or multiply driven nets pass.
SYNTH_LINT = $(SYNTHESIS) lint --top $(1) --rules chip --no-latches $(3) $(addprefix -f ,$(2))

# Router (laypnr) and equivalence checker (eqcheck)
ROUTER ?= laypnr
EQUIVALENCE ?= eqcheck

# Commands that every target needs, as checked before a run
TOOLS_LINT = $(VERILATOR) $(SLANG)
TOOLS_ELAB = $(SYNTHESIS)
TOOLS_TEST = $(VERILATOR) $(SIMULATOR)
TOOLS_ALL = $(VERILATOR) $(SLANG) $(SIMULATOR) $(SYNTHESIS) $(ROUTER) $(EQUIVALENCE)
