# Tool commands
#
# The Makefile names only the variables below. Each command fails with a
# message of its own when its tool is missing from PATH.

TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# Simulator
SIM_COMPILE ?= $(TOOLS_DIR)sim compile
SIM_RUN ?= $(TOOLS_DIR)sim run
SIM_GATES ?= $(TOOLS_DIR)sim gates

# Structural lint by the synthesis tool
SYNTH_LINT_EXE ?= gatesyn
SYNTH_LINT ?= $(SYNTH_LINT_EXE) lint --rules chip --no-latches \
  $(foreach define,$(SYNTH_DEFINES),-D $(define)) \
  $(foreach model,$(MACRO_MODELS),--ours $(model)) \
  $(foreach macro,$(MACROS),--blackbox $(macro)) \
  $(foreach gate,$(CLOCK_GATE_MODULES),--blackbox $(gate))

# Synthesis
SYNTH ?= $(TOOLS_DIR)synth

# Router, run under the stock flow in place of its own executable
ROUTER_EXE ?= /usr/local/bin/laypnr
LAYOUT ?= ROUTER=$(ROUTER_EXE) FLOW_HOME=$(FLOW_HOME) $(TOOLS_DIR)layout

# Equivalence checker, with the reference written by the synthesis tool
EQUIV_EXE ?= eqcheck
EQUIV ?= SYNTH=$(SYNTH_LINT_EXE) EQUIV=$(EQUIV_EXE) $(TOOLS_DIR)equiv

# Versions of the four tools
TOOL_VERSION_COMMANDS ?= \
  "poppy --version" \
  "gatesyn --version" \
  "laypnr -version" \
  "eqcheck --version"
