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

.PHONY: ci lint elab test sim mutants coverage formal synth pnr gls clean

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# The tests, coverage, proofs, mutants, lint and elaboration run side by
# side, each with a job count of its own, the longest parts first. Coverage
# and the tests may each use every core, and the proofs three. A part that
# fails is recorded in $(CI_DIR) and the others still run. Each part's output
# is printed whole when it ends, and ci fails when any part failed. The parts
# take no slots from a shared job server, because the coverage builds' make
# then wins nearly every slot from the runners.
CI_CORES    ?= $(shell nproc)
CI_DIR       = $(BUILD)/ci
CI_PARTS    := test coverage formal mutants lint elab
CI_ARGS_test     = TEST_JOBS=$(CI_CORES)
CI_ARGS_coverage = COV_JOBS=$(CI_CORES)
CI_ARGS_formal   = FORMAL_JOBS=3
CI_ARGS_mutants  = MUTANT_JOBS=2
# Coverage yields to the other parts, because the proofs' time-outs are
# wall-clock limits and the tests hold the longest runs
CI_NICE_coverage = nice -n 5

.PHONY: $(addprefix ci-,$(CI_PARTS))

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	+@$(MAKE) --no-print-directory -k -j$(words $(CI_PARTS)) --output-sync=recurse \
	  $(addprefix ci-,$(CI_PARTS))
	@failed=; for part in $(CI_PARTS); do \
	  rc=$$(cat $(CI_DIR)/$$part.rc 2>/dev/null || echo "no status"); \
	  echo "ci: $$part exit $$rc after $$(cat $(CI_DIR)/$$part.seconds 2>/dev/null) s"; \
	  test "$$rc" = 0 || failed="$$failed $$part"; \
	done; \
	test -z "$$failed" || { echo "ci: failed:$$failed" >&2; exit 1; }

$(addprefix ci-,$(CI_PARTS)): ci-%:
	@start=$$(date +%s); \
	{ MAKEFLAGS= $(CI_NICE_$*) $(MAKE) --no-print-directory $* $(CI_ARGS_$*); echo $$? > $(CI_DIR)/$*.rc; } 2>&1 | tee $(CI_DIR)/$*.log; \
	echo $$(( $$(date +%s) - start )) > $(CI_DIR)/$*.seconds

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
	@$(PYTHON) scripts/flist.py --rtl $(RTL_DIR) $(DESIGN_F) > $@.$$$$ && mv -f $@.$$$$ $@

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# make test runs the whole list, make test T="name ..." a selection. The
# longest tests start first, by the seconds of dv/run_seconds.tsv, which
# RECORD=1 writes anew from the runs of make test and make mutants.
T      ?=
RECORD ?=

test:
	+$(PYTHON) scripts/run_tests.py --list dv/tests.list --build $(BUILD)/test \
	  $(if $(T),--only "$(T)") $(if $(RECORD),--record) $(if $(TEST_JOBS),--jobs $(TEST_JOBS))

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
# With SIM_CACHE set, builds are kept there and shared by every test of one
# configuration, which then must read its file list from one path.
SIM_LIST    = $(if $(SIM_CACHE),$(SIM_CACHE)/lists/$(subst /,_,$(RTL_DIR)/$(F)),$(TEST_BUILD)/files.f)

sim:
	@test -n "$(F)" -a -n "$(TOP_TB)" || { echo "make sim needs F and TOP_TB" >&2; exit 1; }
	@mkdir -p $(TEST_BUILD) $(dir $(SIM_LIST))
	@$(PYTHON) scripts/flist.py --rtl $(RTL_DIR) $(F) > $(TEST_BUILD)/files.f
	@$(if $(SIM_CACHE),cp $(TEST_BUILD)/files.f $(SIM_LIST).$$$$ && mv -f $(SIM_LIST).$$$$ $(SIM_LIST))
	$(call sim_run,$(SIM_LIST),$(TOP_TB),$(DEFINES),$(PARAMS),$(SEED),$(PLUSARGS),$(RANDOM_INIT))

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	+$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants $(if $(RECORD),--record) \
	  $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The full design with the RAM macros, at the slow corner. Each unit is kept
# whole so that its area and paths can be reported, and so is each copy of
# the triplicated configuration, which must not be merged.
PLATFORM_DIR   ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR   = $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS       = $(addprefix $(ASAP7_LIB_DIR)/, \
                    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
FAST_LIBS       = $(subst _SS_,_FF_,$(SLOW_LIBS))
MACRO_LIBS      = $(ASAP7_LIB_DIR)/fakeram7_256x256.lib $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib
SYNTH_LIBS      = $(SLOW_LIBS) $(MACRO_LIBS)
SYNTH_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_SDC       = syn/ctc.sdc
SYNTH_DIR       = $(BUILD)/synth

UNITS        := u_timing u_cfg u_edge u_deskew u_coinc u_l1buf u_match u_derand u_pack u_tpgen u_scanmon \
                u_drift u_noise
UNIT_MODULES := ctc_timing ctc_cfg ctc_edge ctc_deskew ctc_coinc ctc_l1buf ctc_match ctc_derand \
                ctc_pack ctc_tpgen ctc_scanmon ctc_drift ctc_noise
TMR_MODULE   := ctc_cfg_tmr_copy
TMR_COPIES   := u_cfg/u_copy_a u_cfg/u_copy_b u_cfg/u_copy_c

synth: $(BUILD)/design.f
	@test -d "$(ASAP7_LIB_DIR)" || { echo "make synth: no ASAP7 libraries in '$(ASAP7_LIB_DIR)'" >&2; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	$(call synth_run,$<,$(TOP),$(DEFINES_macros),,$(SYNTH_DIR),$(UNIT_MODULES) $(TMR_MODULE),0) \
	  > $(SYNTH_DIR)/synth.log 2>&1 || { tail -n 20 $(SYNTH_DIR)/synth.log >&2; exit 1; }
	$(PYTHON) scripts/synth_report.py --run $(SYNTH_DIR) --units "$(UNITS)" \
	  --copies "$(TMR_COPIES)" --out $(SYNTH_DIR)/summary.txt

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Each block is synthesized alone and laid out by the stock flow at the slow
# and fast corners, then its routed netlist is proved equal to the RTL. The
# top runs at four boards. A unit alone takes the unit port budgets of the
# constraints. Units up to about 50,000 cells run whole at full size, and the
# larger ones at the board count that brings them below 40,000 cells. The
# edge unit counts channels, 16 a board. The top places its register files
# before the other macros (syn/pnr/macro_place.tcl). The fast corner reads
# its libraries from a copy in the block's folder, in which the timing groups
# that the slow cells lack are folded into the others
# (scripts/fold_fast_arcs.py). Every step records its outcome, and the
# summary decides.
PNR_BLOCKS ?= ctc_top ctc_timing ctc_coinc ctc_l1buf ctc_match ctc_derand ctc_pack ctc_tpgen \
              ctc_drift ctc_cfg ctc_edge ctc_deskew ctc_scanmon ctc_noise
PNR_DIR     = $(BUILD)/pnr
PNR_CONFIG  = syn/pnr/config.mk
PNR_SIGNOFF = syn/pnr/signoff.tcl

PNR_PARAMS_ctc_top     := N_BOARDS=4
PNR_PARAMS_ctc_cfg     := N_BOARDS=4
PNR_PARAMS_ctc_edge    := N_CH=128
PNR_PARAMS_ctc_deskew  := N_BOARDS=2
PNR_PARAMS_ctc_scanmon := N_BOARDS=4
PNR_PARAMS_ctc_noise   := N_BOARDS=8
PNR_KEEP_ctc_top   := $(TMR_MODULE)
PNR_KEEP_ctc_cfg   := $(TMR_MODULE)
PNR_FLOW_ctc_top   := CORE_UTILIZATION=40 MACRO_PLACEMENT_TCL=$(abspath syn/pnr/macro_place.tcl) HOLD_SLACK_MARGIN=20
PNR_FLOW_ctc_derand := 'MACRO_PLACE_HALO=10 10' CORE_UTILIZATION=40

pnr_unit_ports = $(if $(filter ctc_top,$(1)),,1)
pnr_fast_dir   = $(abspath $(PNR_DIR)/$(1)/fast_libs)
pnr_env        = CTC_UNIT_PORTS=$(call pnr_unit_ports,$(1)) CTC_SIGNOFF_TSV=$(abspath $(PNR_DIR)/$(1)/signoff.tsv) \
                 CTC_SIGNOFF_PATHS=$(abspath $(PNR_DIR)/$(1)/signoff_paths.tsv) \
                 CTC_FAST_LIBS="$(addprefix $(call pnr_fast_dir,$(1))/,$(notdir $(FAST_LIBS)))"
pnr_netlist    = $(PNR_DIR)/$(1)/synth/netlist.v

# One step of a block: $(1) block, $(2) step it needs, $(3) step, $(4) command.
# A step whose input step failed is recorded as skipped.
pnr_step = if test "$$(cat $(PNR_DIR)/$(1)/$(2).rc)" = 0; then \
	  $(4) > $(PNR_DIR)/$(1)/$(3).log 2>&1; echo $$? > $(PNR_DIR)/$(1)/$(3).rc; \
	  else echo skipped > $(PNR_DIR)/$(1)/$(3).rc; fi

# The gate-level runs take the four-board top's netlist of the layout, and
# either summary can fail the target.
pnr: $(addprefix pnr-,$(PNR_BLOCKS))
	$(MAKE) --no-print-directory gls GLS_NETLIST=$(call pnr_netlist,ctc_top); echo $$? > $(PNR_DIR)/gls.rc
	$(PYTHON) scripts/pnr_report.py --dir $(PNR_DIR) --out $(PNR_DIR)/summary.txt $(PNR_BLOCKS)
	@test "$$(cat $(PNR_DIR)/gls.rc)" = 0 || { echo "make pnr: the gate-level runs failed, see $(GLS_DIR)/summary.txt" >&2; exit 1; }

pnr-%: $(BUILD)/design.f
	@test -d "$(ASAP7_LIB_DIR)" || { echo "make pnr: no ASAP7 libraries in '$(ASAP7_LIB_DIR)'" >&2; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	$(PYTHON) scripts/fold_fast_arcs.py --out $(call pnr_fast_dir,$*) \
	  $(foreach f,$(FAST_LIBS),--pair $(f) $(subst _FF_,_SS_,$(f))) > $(PNR_DIR)/$*/fast_libs.log
	$(call pnr_env,$*) $(call synth_run,$<,$*,$(DEFINES_macros),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/synth,$(PNR_KEEP_$*),1) \
	  > $(PNR_DIR)/$*/synth.log 2>&1; echo $$? > $(PNR_DIR)/$*/synth.rc
	$(call pnr_step,$*,synth,flow,$(call pnr_env,$*) \
	  $(call pnr_run,$(PNR_CONFIG),$*,$(PNR_DIR)/$*,$(call pnr_netlist,$*),$(PNR_FLOW_$*)))
	$(call pnr_step,$*,flow,signoff,$(call pnr_env,$*) \
	  $(call pnr_script,$(PNR_CONFIG),$*,$(PNR_DIR)/$*,$(call pnr_netlist,$*),$(PNR_FLOW_$*),$(PNR_SIGNOFF)))
	$(call pnr_step,$*,flow,equiv, \
	  $(call equiv_run,$<,$*,$(DEFINES_macros),$(PNR_PARAMS_$*),$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/synth/stages,$(PNR_DIR)/$*/equiv))

# -----------------------------------------------------------------------------
# Gate-level simulation
# -----------------------------------------------------------------------------
# The four-board top is synthesized as for its layout, with the copies of the
# configuration kept whole, unless GLS_NETLIST names a netlist. The netlist
# then runs from X: a reset check, the smoke test and the copy upset test.
# Every run records its outcome, and the summary decides.
GLS_DIR      = $(BUILD)/gls
GLS_NETLIST ?=
GLS_SOURCE   = $(or $(GLS_NETLIST),$(GLS_DIR)/synth/netlist.v)
GLS_CELLS    = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
               $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_KNOWN    = dv/gls/known_issues.txt

GLS_RUNS           := reset smoke copy_upset
GLS_TOP_reset      := tb_gls_reset
GLS_F_reset        := dv/gls/tb_gls_reset.f
GLS_SEED_reset     := 1
GLS_TEST_reset     := gls_reset
GLS_TOP_smoke      := tb_gls_ctc
GLS_F_smoke        := dv/gls/tb_gls.f
GLS_SEED_smoke     := 1
GLS_TEST_smoke     := smoke
GLS_TOP_copy_upset := tb_gls_ctc
GLS_F_copy_upset   := dv/gls/tb_gls.f
GLS_SEED_copy_upset := 3
GLS_TEST_copy_upset := cfg_copy_upset

.PHONY: gls-prepare

gls: $(addprefix gls-run-,$(GLS_RUNS))
	$(PYTHON) dv/gls/gls_report.py --dir $(GLS_DIR) --netlist $(GLS_SOURCE) --known $(GLS_KNOWN) \
	  --out $(GLS_DIR)/summary.txt $(foreach r,$(GLS_RUNS),$(r)=$(GLS_TEST_$(r)))

gls-prepare: $(BUILD)/design.f
	@test -d "$(ASAP7_LIB_DIR)" || { echo "make gls: no ASAP7 libraries in '$(ASAP7_LIB_DIR)'" >&2; exit 1; }
	@rm -rf $(GLS_DIR) && mkdir -p $(GLS_DIR)
	$(if $(GLS_NETLIST),,$(call synth_run,$<,ctc_top,$(DEFINES_macros),$(PNR_PARAMS_ctc_top),$(GLS_DIR)/synth,$(TMR_MODULE),0) \
	  > $(GLS_DIR)/synth.log 2>&1 || { tail -n 20 $(GLS_DIR)/synth.log >&2; exit 1; })
	$(PYTHON) dv/gls/gls_flops.py --netlist $(GLS_SOURCE) --out $(GLS_DIR)/include
	@{ echo $(GLS_SOURCE); for word in $(call gls_cell_words,$(GLS_CELLS)); do echo "$$word"; done; \
	  for model in $(MACRO_MODELS); do echo $$model; done; echo +incdir+$(GLS_DIR)/include; } \
	  > $(GLS_DIR)/netlist.f

# A run that fails still lets the others and the summary run.
gls-run-%: gls-prepare
	@rm -rf $(GLS_DIR)/$* && mkdir -p $(GLS_DIR)/$*
	@{ echo -f $(GLS_DIR)/netlist.f; echo -f $(GLS_F_$*); } > $(GLS_DIR)/$*/files.f
	@start=$$(date +%s); \
	$(call gls_sim_run,$(GLS_DIR)/$*/files.f,$(GLS_TOP_$*),$(GLS_SEED_$*),$(if $(filter tb_gls_ctc,$(GLS_TOP_$*)),+TEST=$(GLS_TEST_$*))) \
	  > $(GLS_DIR)/$*/sim.log 2>&1; echo $$? > $(GLS_DIR)/$*/rc; \
	echo $$(( $$(date +%s) - start )) > $(GLS_DIR)/$*/seconds; \
	echo "gls $*: exit $$(cat $(GLS_DIR)/$*/rc) after $$(cat $(GLS_DIR)/$*/seconds) s"

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# The tests of COV_LIST are built and run again for line, branch and
# cover-point coverage, their data is merged, and the summary in
# $(COV_DIR)/summary.txt judges the totals. Unreachable RTL is waived beside
# its lines. COV_ONLY="name ..." runs other tests of the lists instead, and
# their figures are not judged.
COV_DIR     ?= $(BUILD)/cov
COV_LIST    ?= dv/coverage.list
COV_JOBS    ?= $(shell nproc)
COV_MINIMUM ?= 90
COV_ONLY    ?=
# Testbenches compiled without optimization. The deskew testbench compiles
# to one function of some 200,000 lines, which takes half an hour with
# optimization and half a minute without. The test-pulse runs take a second
# or two either way, and its two builds compile in 780 processor seconds with
# optimization and in 290 without.
COV_QUICK   ?= tb_deskew tb_tpgen tb_timing
# Under a parent make with a job server the builds and runs take its slots
cov_jobs     = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(COV_JOBS))

coverage:
	$(PYTHON) scripts/coverage.py plan --out $(COV_DIR) --list $(COV_LIST) \
	  --quick "$(COV_QUICK)" --only "$(COV_ONLY)"
	+$(MAKE) --no-print-directory -f $(COV_DIR)/plan.mk $(cov_jobs) all
	$(PYTHON) scripts/coverage.py runs --out $(COV_DIR)
	$(call cov_merge,$(COV_DIR)/merged.dat,$(COV_DIR)/passed.txt)
	$(call cov_report,$(COV_DIR)/merged.dat) > $(COV_DIR)/report.txt
	$(call cov_bins,$(COV_DIR)/merged.dat) > $(COV_DIR)/bins.txt
	@rm -rf $(COV_DIR)/annotated
	$(call cov_annotate,$(COV_DIR)/merged.dat,$(COV_DIR)/annotated) > $(COV_DIR)/annotate.log
	$(PYTHON) scripts/coverage.py report --out $(COV_DIR) --minimum $(COV_MINIMUM)

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
# The proofs of dv/formal run at four boards, FORMAL_JOBS tasks at once, the
# files of the longest tasks first. Each prints one line, and any failed,
# undecided or timed-out proof fails the target. An open proof that its .sby
# file lists as a known issue runs only as a bounded check of the depth given
# there and does not fail the target.
FORMAL_DIR   = $(BUILD)/formal
FORMAL_JOBS ?= 4
FORMAL_FILES = dv/formal/r3.sby dv/formal/noise.sby dv/formal/match.sby dv/formal/derand.sby \
               dv/formal/pack.sby dv/formal/relq.sby dv/formal/stream.sby dv/formal/cfg_move.sby \
               dv/formal/fsel.sby dv/formal/m059.sby

formal:
	+$(call formal_run,$(FORMAL_DIR),$(FORMAL_FILES),$(FORMAL_JOBS))

# -----------------------------------------------------------------------------
# Housekeeping
# -----------------------------------------------------------------------------
clean:
	rm -rf $(BUILD)

FORCE:
