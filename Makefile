# =============================================================================
# Makefile : lint, tests, elaboration and sign-off targets
# =============================================================================

include tools/tools.mk

PYTHON       ?= python3
BUILD        ?= build
RTL_DIR      ?= rtl

# -----------------------------------------------------------------------------
# Design builds
# -----------------------------------------------------------------------------
# Every shipped build is linted and elaborated: the default parameters, the
# four-board build used by unit tests and proofs, and the macro build.
DESIGN_F     ?= rtl/ctc.f
TOP          ?= ctc_top
BUILDS       ?= default boards4 macros

MACRO_MODELS := dv/models/fakeram7_256x256.v dv/models/fakeregfile_128x64.v

DEFINES_default :=
PARAMS_default  :=
MODELS_default  :=
DEFINES_boards4 :=
PARAMS_boards4  := N_BOARDS=4
MODELS_boards4  :=
DEFINES_macros  := CTC_ASAP7_MACROS
PARAMS_macros   :=
MODELS_macros   := $(MACRO_MODELS)

VERILATOR_WAIVERS := dv/lint_waivers.vlt
SLANG_WAIVERS     := dv/lint_waivers_slang.f

.PHONY: ci lint elab test sim mutants coverage formal synth pnr model clean

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
ci: lint test elab mutants

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

lint-%: $(BUILD)/design.f
	$(call lint_verilator_run,$<,$(TOP),$(DEFINES_$*),$(PARAMS_$*),$(VERILATOR_WAIVERS),$(MODELS_$*))
	$(call lint_slang_run,$<,$(TOP),$(DEFINES_$*),$(PARAMS_$*),$(SLANG_WAIVERS),$(MODELS_$*))

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%: $(BUILD)/design.f
	$(call elab_run,$<,$(TOP),$(DEFINES_$*),$(PARAMS_$*),$(MODELS_$*))

$(BUILD)/design.f: FORCE
	@mkdir -p $(@D)
	@$(PYTHON) scripts/flist.py --rtl $(RTL_DIR) $(DESIGN_F) > $@

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# make test runs the whole list, make test T="name ..." a selection.
T ?=

test:
	$(PYTHON) scripts/run_tests.py --list dv/tests.list $(if $(T),--only "$(T)")

# One simulation, as the test list calls it. F is a file list, TOP_TB the
# testbench, and DEFINES and PARAMS are lists of NAME=VALUE words.
F          ?=
TOP_TB     ?=
SEED       ?= 1
DEFINES    ?=
PARAMS     ?=
PLUSARGS   ?=
# RANDOM_INIT="SEED MODULE" starts MODULE from a random state
RANDOM_INIT ?=
TEST_BUILD ?= $(BUILD)/sim

sim:
	@test -n "$(F)" -a -n "$(TOP_TB)" || { echo "make sim needs F and TOP_TB" >&2; exit 1; }
	@mkdir -p $(TEST_BUILD)
	@$(PYTHON) scripts/flist.py --rtl $(RTL_DIR) $(F) > $(TEST_BUILD)/files.f
	$(call sim_run,$(TEST_BUILD)/files.f,$(TOP_TB),$(DEFINES),$(PARAMS),$(SEED),$(PLUSARGS),$(RANDOM_INIT))

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run

# -----------------------------------------------------------------------------
# Targets not yet implemented
# -----------------------------------------------------------------------------
# Each one fails until it is written, so that a check that cannot run is
# never taken for a pass.
#   coverage  line and branch coverage of the test list, 90% of lines
#   formal    proofs in dv/formal at reduced sizes
#   synth     full-size synthesis against syn/ctc.sdc
#   pnr       synthesis and the router per block from syn/config.mk
#   model     protocol models, outside CI
coverage formal synth pnr model:
	@echo "make $@: not yet implemented" >&2
	@exit 1

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)

FORCE:
