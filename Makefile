# ============================================================================
# Makefile : lint, elaboration, tests and protocol models
# ============================================================================

BUILD    ?= build
JOBS     ?= $(shell nproc)
VERILATOR ?= verilator
SLANG    ?= slang

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/equiv.mk
include tools/gl.mk
include formal/formal.mk
-include model/model.mk

RTL_INC  := -Irtl/include
LINT_CFG := rtl/lint/verilator.vlt

# Verilator joins its C++ files into one file per build job unless told otherwise. For
# the top bench that gave a few files of tens of megabytes, each needing gigabytes to
# compile, with cores idle while the last ones finished. A fixed count keeps the files
# small and the build the same whatever the job count.
VL_GROUPS := 64
VL_FLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(RTL_INC) \
             -j $(JOBS) --build-jobs $(JOBS) --output-groups $(VL_GROUPS) \
             --x-assign unique --x-initial unique

# Code that runs once at start-up (constructors, initial blocks, the coverage point
# table) is compiled without optimization, and the code of every cycle with -O1.
VL_OPT    := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
VL_RUN    := +verilator+rand+reset+2 +verilator+seed+@SEED@ +TEST=@TEST@

# The top bench is built with line, branch and cover-point counters, and each of its
# Verilator runs in make test leaves one coverage file, which make coverage merges.
COV_BUILD_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
COV_RUN_ARGS    := +verilator+coverage+file+$(BUILD)/coverage/runs/@TEST@.@SEED@.dat
COVERAGE_TARGET := 90
COVERAGE_KNOWN_ISSUE ?=

.PHONY: all check lint elab test coverage mutants clean

all: lint elab test

# lint, elab, formal, mutants, test and coverage, the independent steps side by side
check:
	BUILD=$(BUILD) dv/run_checks.sh

# ============================================================================
# Lint
# ============================================================================

LINT_BUILDS := full layout

lint: $(addprefix lint-,$(LINT_BUILDS))

lint-full:
	$(VERILATOR) --lint-only -Wall $(RTL_INC) $(LINT_CFG) -f rtl/tsp_llc.f --top-module tsp_llc_top
	$(SLANG) $(RTL_INC) -f rtl/tsp_llc.f --top tsp_llc_top --quiet

lint-layout:
	$(VERILATOR) --lint-only -Wall $(RTL_INC) $(LINT_CFG) +define+TSP_LAYOUT_SLICE -f rtl/tsp_slice.f \
	  --top-module tsp_slice
	$(SLANG) $(RTL_INC) -DTSP_LAYOUT_SLICE -f rtl/tsp_slice.f --top tsp_slice --quiet

# ============================================================================
# Elaboration in synthesis
# ============================================================================

elab:
	$(call team_elab,tsp_llc_top,rtl/tsp_llc.f)

# ============================================================================
# Tests
# ============================================================================

# Every source and file list counts for every bench, because file lists nest and
# include files are not named in them
BENCH_SOURCES := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.vlt')

# One bench: $(1) name, $(2) file list, $(3) top module, $(4) test list, $(5) design module,
# $(6) compiler flags in place of VL_OPT, $(7) run-time arguments of the Verilator runs
define bench
$(BUILD)/vl/$(1)/V$(3): $(2) $$(BENCH_SOURCES)
	@mkdir -p $$(@D)
	$(VERILATOR) $(VL_FLAGS) $(if $(6),$(6),$(VL_OPT)) -f $(2) --top-module $(3) -Mdir $$(@D) -o V$(3) \
	  > $$(@D)/build.log 2>&1 \
	  || { tail -n 40 $$(@D)/build.log; exit 1; }

.PHONY: test-$(1)-vl test-$(1)-team
test-$(1)-vl: $(BUILD)/vl/$(1)/V$(3)
	LIST_JOBS=$$(VL_LIST_JOBS) LIST_FIRST="$$(LIST_FIRST_$(1))" \
	  dv/run_tests.sh $(4) $(BUILD)/results/$(1)-vl "$(BUILD)/vl/$(1)/V$(3) $(VL_RUN) $(7)"

test-$(1)-team:
	LIST_JOBS=$$(or $$(LIST_JOBS_$(1)),$$(if $$(filter $(1),$$(VL_TEST_BENCHES)),$$(TEAM_LIST_JOBS),1)) \
	  LIST_FIRST="$$(LIST_FIRST_$(1))" \
	  nice -n $$(TEAM_NICE) \
	  dv/run_tests.sh $(4) $(BUILD)/results/$(1)-team "$(call team_sim_cmd,$(2),$(3),$(5),$(1)-@SLOT@)"

TEST_RUNS += $(if $(filter $(1),$(VL_TEST_BENCHES)),test-$(1)-vl) test-$(1)-team
endef

# Every bench runs under the team simulator. Only the top bench also runs under Verilator in
# make test, because its runs give the line, branch and cover point figures and the
# testbench must run under both simulators; a unit bench's Verilator build is made only by
# make mutants and on request (make test-NAME-vl).
VL_TEST_BENCHES := top

include dv/benches.mk

# The top bench's Verilator build and its two lists go first, because they take longest,
# and the two long lists of the slice bench follow them.
LONG_RUNS := test-top-vl test-top-team test-slice-team test-slice_layout-team
TEST_RUNS := $(filter $(TEST_RUNS),$(LONG_RUNS)) $(filter-out $(LONG_RUNS),$(TEST_RUNS))

# Bench lists side by side, and runs of one list side by side. Each run of the team
# simulator gets a compile cache of its own run slot, so that no two runs share one.
TEST_JOBS      ?= $(JOBS)
VL_LIST_JOBS   ?= 4
TEAM_LIST_JOBS ?= 4

# The Verilator build and runs of the top bench are the longest chain, so the lists of the
# team simulator run at a lower priority beside them. The longest tests of a list start first.
TEAM_NICE      ?= 5
LIST_FIRST_top ?= isolation wb_victim_race

# The slice bench's lists hold over 60 runs each, so two run side by side, each slot with
# its own compile cache.
LIST_JOBS_slice        ?= 2
LIST_JOBS_slice_layout ?= 2

test:
	@rm -rf $(BUILD)/results $(BUILD)/coverage
	@mkdir -p $(BUILD)/results $(BUILD)/coverage/runs
	@status=0; \
	$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(TEST_RUNS) || status=1; \
	expected=$(words $(TEST_RUNS)); \
	found=$$(ls $(BUILD)/results/*/summary 2>/dev/null | wc -l); \
	cat $(BUILD)/results/*/summary 2>/dev/null | awk -v missing=$$((expected - found)) \
	  '{ p += $$1; f += $$2; k += $$3; cpu += $$4 } \
	   END { f += missing; \
	         if (missing) print missing " test runs did not start (build failed)"; \
	         print "CPU time of the test runs: " cpu " s"; \
	         print "known issues: " k; print "test: " p " passed, " f " failed" }'; \
	exit $$status

# ============================================================================
# Coverage of the RTL by the top-level tests
# ============================================================================

coverage:
	dv/coverage/report.sh $(BUILD)/coverage $(COVERAGE_TARGET) "$(COVERAGE_KNOWN_ISSUE)"

# ============================================================================
# Long page migration run, outside CI
# ============================================================================

.PHONY: mig-2000 mig-2000-team
mig-2000: $(BUILD)/vl/top/Vtb_top
	@mkdir -p $(BUILD)/results
	$(BUILD)/vl/top/Vtb_top $(subst @TEST@,mig_random,$(subst @SEED@,7,$(VL_RUN))) +MIGRATIONS=2000 \
	  +verilator+coverage+file+$(BUILD)/results/mig-2000.dat \
	  > $(BUILD)/results/mig-2000.log 2>&1; status=$$?; tail -n 8 $(BUILD)/results/mig-2000.log; exit $$status

# the same run under the team simulator
mig-2000-team:
	@mkdir -p $(BUILD)/results
	$(subst @TEST@,mig_random,$(subst @SEED@,7,$(call team_sim_cmd,dv/tb/tb.f,tb_top,tsp_llc_top,mig-2000))) \
	  +MIGRATIONS=2000 > $(BUILD)/results/mig-2000-team.log 2>&1; status=$$?; \
	  tail -n 8 $(BUILD)/results/mig-2000-team.log; exit $$status

# ============================================================================
# Mutants (deliberate test bugs, applied to copies only)
# ============================================================================

# units whose own tests pass and whose rows are all caught or proved equivalent; a proved row
# counts only after make formal has passed its proofs in the same build
MUTANT_UNITS ?= common secded arrays wbb_snoop color_mon egress fault_merge mem_master tt io_bridge \
                ctrl slice advisor mig_engine page_filter tracker

MUTANT_JOBS ?= 4

mutants:
	BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

# the two halves of make mutants, so that the rows can run beside make formal and be
# reported once its proofs are known
.PHONY: mutants-run mutants-report
mutants-run:
	BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_STEP=run dv/mutants/run.sh $(MUTANT_UNITS)

mutants-report:
	BUILD=$(BUILD) MUTANT_STEP=report dv/mutants/run.sh $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
