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
# Each build compiles on one thread, because the test runner already runs
# several tests at once
SIM_FLAGS     ?= --build-threads 1
# A build kept in SIM_CACHE is found again by the words of its command less
# the seed and the plusargs, so the file list path must be the same for each
# test of a configuration. The simulator checks the sources and rebuilds when
# one has changed.
SIM_CACHE     ?=

# $(5) seed, $(6) plusargs, $(7) random start state: "SEED MODULE" or empty
sim_run = $(SIM) $(SIM_FLAGS) $(if $(SIM_CACHE),--cache $(SIM_CACHE)) -f $(1) --top $(2) --seed $(5) \
  $(foreach d,$(3),+define+$(d)) $(foreach p,$(4),-G $(p)) $(6) \
  $(if $(7),--two-state=random:$(word 1,$(7)) --two-state-module $(word 2,$(7)))

# Gate-level simulation of a synthesized netlist: the kit's cell models are
# read as libraries, without their timing, and every flop starts at X. Files
# with no time unit of their own take 1ns/1ps. $(1) file list, $(2)
# testbench top, $(3) seed, $(4) plusargs.
GLS_SIM_FLAGS ?= -nospecify --timescale 1ns/1ps

gls_sim_run = $(SIM) $(GLS_SIM_FLAGS) -f $(1) --top $(2) --seed $(3) $(4)

# File list words that read $(1) as cell libraries
gls_cell_words = $(foreach f,$(1),-v $(f))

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
# Coverage
# -----------------------------------------------------------------------------
# The simulator of the tests counts no coverage, so the testbenches are built a
# second time with Verilator. The model is compiled by a recursive make so that
# all builds share one job limit. $(5) build folder, $(6) 1 compiles without
# optimization, $(7) configuration file of the coverage scope, $(8) folder of
# the shared run-time library.
VERILATOR_COVERAGE  ?= verilator_coverage
COV_VERILATE_FLAGS  ?= --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --output-split 20000
COV_COMPILE_FLAGS   ?= OPT_FAST=-O1 OPT_SLOW=-O0
COV_QUICK_FLAGS     ?= OPT_FAST=-O0 OPT_SLOW=-O0
COV_RUN_TIMEOUT     ?= 3600

cov_verilate = $(VERILATOR) $(COV_VERILATE_FLAGS) --top-module $(2) -f $(1) $(7) \
  $(foreach d,$(3),-D$(d)) $(foreach p,$(4),-G$(p)) --Mdir $(5) -o sim

cov_compile = $(MAKE) --no-print-directory -C $(5) -f V$(2).mk \
  $(if $(6),$(COV_QUICK_FLAGS),$(COV_COMPILE_FLAGS))

# The run-time library is the same for every build, so it is compiled once
# with an empty model in $(1) and copied into each build after verilation,
# which leaves it newer than the build's make file.
cov_runtime = mkdir -p $(1) && printf 'module runtime;\ninitial \#1;\nendmodule\n' > $(1)/runtime.v && \
  $(VERILATOR) $(COV_VERILATE_FLAGS) --top-module runtime $(1)/runtime.v --Mdir $(1) -o sim && \
  $(MAKE) --no-print-directory -C $(1) -f Vruntime.mk

# Once linked, a build keeps its executable alone: the sources, objects and
# precompiled headers of a testbench take some 300 MB, and the plan holds
# some 60 builds.
cov_build = $(call cov_verilate,$(1),$(2),$(3),$(4),$(5),,$(7)) && \
  cp $(8)/verilated*.o $(5)/ && $(call cov_compile,$(1),$(2),$(3),$(4),$(5),$(6)) && \
  find $(5) -type f ! -name sim -delete

# One run of a build. $(1) build folder, $(2) seed, $(3) plusargs, $(4)
# coverage data written.
cov_run = timeout $(COV_RUN_TIMEOUT) $(1)/sim +verilator+seed+$(2) \
  +verilator+coverage+file+$(4) $(3)

# Merge of the data files named in $(2), one a line, into $(1)
cov_merge = $(VERILATOR_COVERAGE) --write $(1) $$(cat $(2))

# Totals of each coverage type with the hierarchy below them, and the
# covergroups alone down to their bins. $(1) data.
cov_report = $(VERILATOR_COVERAGE) --report summary,hier $(1)
cov_bins   = $(VERILATOR_COVERAGE) --report hier --filter-type covergroup $(1)

# Sources annotated with the counts of merged data. $(1) data, $(2) folder.
cov_annotate = $(VERILATOR_COVERAGE) --annotate $(2) --annotate-min 1 $(1)

# -----------------------------------------------------------------------------
# Synthesis, equivalence and layout
# -----------------------------------------------------------------------------
SYNTH         ?= gatesyn
EQCHECK       ?= eqcheck
PNR           ?= laypnr
FLOW_MAKEFILE ?= $(FLOW_HOME)/Makefile

SYNTH_SCRIPT  ?= tools/synth.tcl
SYNTH_THREADS ?= 6
EQUIV_SCRIPT  ?= tools/equiv.sh
PNR_EXE       ?= $(shell command -v $(PNR))
PNR_CORES     ?= $(shell nproc)

# Synthesis of one block. $(5) output folder, $(6) modules kept whole, $(7) 1
# writes the stages that guide the equivalence check. SYNTH_LIBS (slow corner,
# macros last), SYNTH_DONT_USE and SYNTH_SDC come from the Makefile.
synth_run = $(SYNTH) $(SYNTH_SCRIPT) top=$(2) files=$(1) out=$(5) sdc=$(SYNTH_SDC) \
  "libs=$(SYNTH_LIBS)" "dont_use=$(SYNTH_DONT_USE)" "defines=$(3)" "params=$(4)" \
  "keep=$(6)" stages=$(or $(7),0) threads=$(SYNTH_THREADS)

# Layout of one block by the stock flow from a synthesized netlist.
# $(1) config, $(2) top, $(3) work folder, $(4) netlist, $(5) further
# variables of the flow, $(6) target.
pnr_run = MAKEFLAGS= $(MAKE) -f $(FLOW_MAKEFILE) DESIGN_CONFIG=$(abspath $(1)) \
  DESIGN_NAME=$(2) DESIGN_NICKNAME=$(2) WORK_HOME=$(abspath $(3)) \
  SYNTH_NETLIST_FILES=$(abspath $(4)) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  $(5) $(6)

# A script of the layout's own run on the finished layout of a block.
# $(1) config, $(2) top, $(3) work folder, $(4) netlist, $(5) further
# variables, $(6) script.
pnr_script = $(call pnr_run,$(1),$(2),$(3),$(4),$(5),run RUN_SCRIPT=$(abspath $(6)))

# Equivalence of a routed netlist with the RTL. $(5) routed netlist, $(6)
# stages folder of its synthesis, $(7) work folder.
equiv_run = $(EQUIV_SCRIPT) $(1) $(2) "$(3)" "$(4)" $(5) $(6) $(7) "$(SYNTH_LIBS)"

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# $(1) work folder, $(2) proof files, $(3) tasks run at once. Each task must
# end in PASS.
FORMAL        ?= sby
FORMAL_TIMEOUT ?= 1500

formal_run = $(PYTHON) dv/formal/run_formal.py --sby $(FORMAL) --timeout $(FORMAL_TIMEOUT) \
  --jobs $(3) --work $(1) $(2)
