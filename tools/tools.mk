# =============================================================================
# tools.mk : tool commands for the make targets
# =============================================================================
# The top-level Makefile only calls the functions and variables below, so a
# change of tool is made here alone.
#
# Arguments shared by the functions:
#   $(1) flat file list   $(2) top module   $(3) defines   $(4) parameters
# Defines are given as NAME or NAME=VALUE, parameters as NAME=VALUE.

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------
SIM           ?= poppy sim
SIM_FLAGS     ?=

# $(5) seed, $(6) plusargs, $(7) random start state: "SEED MODULE" or empty
sim_run = $(SIM) $(SIM_FLAGS) -f $(1) --top $(2) --seed $(5) \
  $(foreach d,$(3),+define+$(d)) $(foreach p,$(4),-G $(p)) $(6) \
  $(if $(7),--two-state=random:$(word 1,$(7)) --two-state-module $(word 2,$(7)))

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
# Latches, loops, undriven and multiply driven nets are refused. $(5) lists
# trusted macro models that are read but not judged.
ELAB          ?= gatesyn lint
ELAB_FLAGS    ?= --rules chip --no-latches

elab_run = $(ELAB) $(ELAB_FLAGS) --top $(2) -f $(1) \
  $(foreach d,$(3),-D $(d)) $(foreach p,$(4),-G $(p)) $(foreach m,$(5),--ours $(m))

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
# $(5) waiver file of each linter, $(6) extra source files
VERILATOR     ?= verilator
SLANG         ?= slang
LINT_VERILATOR_FLAGS ?= --lint-only -Wall
LINT_SLANG_FLAGS     ?= -Weverything -Werror --quiet

lint_verilator_run = $(VERILATOR) $(LINT_VERILATOR_FLAGS) --top-module $(2) -f $(1) $(6) \
  $(foreach d,$(3),-D$(d)) $(foreach p,$(4),-G$(p)) $(5)

lint_slang_run = $(SLANG) $(LINT_SLANG_FLAGS) --top $(2) -f $(1) $(6) \
  $(foreach d,$(3),-D $(d)) $(foreach p,$(4),-G $(p)) -f $(5)

# -----------------------------------------------------------------------------
# Synthesis, equivalence and layout
# -----------------------------------------------------------------------------
SYNTH         ?= gatesyn
EQCHECK       ?= eqcheck
PNR           ?= laypnr
FORMAL        ?= sby
FLOW_MAKEFILE ?= $(FLOW_HOME)/Makefile
