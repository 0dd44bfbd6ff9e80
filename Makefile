# =============================================================================
# Makefile : lint, elaboration, tests and mutants for Sawyer-UWB
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
JOBS       ?= $(shell nproc)

BUILDS     := default small mid large
ELAB_BUILDS ?= default
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

VFLAGS     := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
              -Wno-DECLFILENAME -Wno-PINCONNECTEMPTY \
              --x-assign unique --x-initial unique -O2 -j $(JOBS)

# COVERAGE=1 instruments the unit benches as dv/top/top.mk does the models,
# with toggle coverage as well, into obj-cov and a runtime of its own.
# TOP_COVERAGE does the same for the top-level models alone.
COVERAGE   ?= 0
TOP_COVERAGE ?= $(COVERAGE)
ifeq ($(COVERAGE),1)
VFLAGS     += --coverage-line --coverage-expr --coverage-toggle --coverage-user \
              dv/cover/saw_cov.vlt
COV_FILES  := $(wildcard dv/cover/saw_cov_*.sv)
UNIT_OBJ   := obj-cov
RT_NAMES   := verilated_cov verilated_covergroup
else
UNIT_OBJ   := obj
endif

# A compiler cache, where one is installed, lets each mutant build reuse the
# objects of the files that its one-line change leaves alone
ifneq ($(shell command -v ccache),)
export OBJCACHE   ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_MAXSIZE ?= 2G
endif

.PHONY: all ci signoff lint elab test coverage coverage-report coverage-unit-report test-unit test-top top-models $(addprefix top-model-,$(BUILDS)) runtime top-runtime mutants mutants-ci clean $(addprefix test-unit-,$(UNIT_TESTS))

all: lint elab test

# -----------------------------------------------------------------------------
# Continuous integration and sign-off
# -----------------------------------------------------------------------------
# Every step runs, several at a time, each into its own log. A step named in
# dv/known_failures.txt is reported as a known failure and does not fail the
# run, so it stays visible in the log. The steps are listed longest first,
# because make starts them in that order. A simulation uses one core, so
# CI_JOBS defaults to one step per core that the run may use.
#
# CI runs the top-level runs of the CI set plain, the unit benches with
# coverage, the quick proofs and a fixed sample of the mutants. Sign-off runs
# every simulation with coverage, the long runs, every proof and every mutant,
# and the coverage report of the whole set closes it.
CI_JOBS  ?= $(shell nproc)
RESULTS  := $(BUILD)/results
LIST_TOP  = $(shell MAKEFLAGS= MAKELEVEL= $(MAKE) -s --no-print-directory -f dv/top/top.mk $(1))
TOP_RUNS     := $(call LIST_TOP,list-ci)
SIGNOFF_RUNS := $(call LIST_TOP,list-signoff)
TOP_STEPS    := $(addprefix test-top-,$(subst /,-,$(TOP_RUNS)))
SIGNOFF_TOP_STEPS := $(addprefix test-top-,$(subst /,-,$(SIGNOFF_RUNS)))
UNIT_STEPS   := $(addprefix test-unit-,$(UNIT_TESTS))

CI_STEPS      := mutants-ci formal-quick $(TOP_STEPS) $(UNIT_STEPS) comb-paths lint elab
SIGNOFF_STEPS := mutants formal-slow formal $(SIGNOFF_TOP_STEPS) $(TOP_STEPS) $(UNIT_STEPS) \
                 comb-paths lint elab

# A mutant build takes a core or two, so the mutants run a quarter as many at
# once as there are steps
MUTANT_JOBS ?= $(shell n=$$(( $(CI_JOBS) / 4 )); echo $$(( n > 0 ? n : 1 )))

# Runs the steps $(1), then the closing step $(2), with the make variables
# $(3), and prints the summary
define run_steps
@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
+@$(MAKE) --no-print-directory -k -j$(CI_JOBS) JOBS=2 $(3) \
  MUTANT_FLAGS='--jobs $(MUTANT_JOBS) $(MUTANT_FLAGS)' $(addprefix ci-step-,$(1)) || true
+@$(MAKE) --no-print-directory $(3) ci-step-$(2) || true
@pass=0; fail=0; known=""; \
for step in $(1) $(2); do \
  if [ -f $(RESULTS)/$$step.pass ]; then pass=$$((pass + 1)); \
  elif grep -qx "$$step" dv/known_failures.txt 2>/dev/null; then known="$$known $$step"; \
  else fail=$$((fail + 1)); echo "ci: $$step FAILED, log in $(RESULTS)/$$step.log"; \
    tail -20 $(RESULTS)/$$step.log; fi; \
done; \
[ -z "$$known" ] || echo "ci: known failures, listed in the README:$$known"; \
echo "ci: $$pass passed, $$fail failed"; \
[ $$fail -eq 0 ]
endef

ci:
	$(call run_steps,$(CI_STEPS),coverage-unit-report,COVERAGE=1 TOP_COVERAGE=0)

signoff:
	$(call run_steps,$(SIGNOFF_STEPS),coverage-report,COVERAGE=1 TOP_COVERAGE=1)

# Each top-level step waits only for the model of its own build, and the
# accuracy total of a build for its parts. The runtimes come first.
ALL_TOP_STEPS := $(addprefix ci-step-,$(TOP_STEPS) $(SIGNOFF_TOP_STEPS))
$(foreach b,$(BUILDS),$(eval $(filter ci-step-test-top-$(b)-%,$(ALL_TOP_STEPS)): top-model-$(b)))
$(addprefix ci-step-,$(UNIT_STEPS)): runtime
$(addprefix top-model-,$(BUILDS)): top-runtime
$(foreach b,$(BUILDS),$(eval ci-step-test-top-$(b)-accuracy_total: $(filter-out %_total ci-step-test-top-$(b)-accuracy,$(filter ci-step-test-top-$(b)-accuracy%,$(ALL_TOP_STEPS)))))

ci-step-%:
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $* > $(RESULTS)/$*.log 2>&1; then touch $(RESULTS)/$*.pass; r=pass; \
	else touch $(RESULTS)/$*.fail; r=FAIL; fi; \
	echo "ci: $* $$r in $$(( $$(date +%s) - start )) s: $$(grep -E 'passed, [0-9]+ failed|clean|killed' $(RESULTS)/$*.log | tail -1)"

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall syn/lint_waivers.vlt -f rtl/saw_$$b.f --top-module saw_top || exit 1; \
	  echo "lint: slang $$b"; \
	  slang -f syn/slang.f -f rtl/saw_$$b.f --top saw_top -q || exit 1; \
	done

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(ELAB_BUILDS); do \
	  echo "elab: yosys $$b"; \
	  bash syn/elab.sh rtl/saw_$$b.f $(BUILD)/elab/$$b.log || exit 1; \
	done

# -----------------------------------------------------------------------------
# Combinational paths
# -----------------------------------------------------------------------------
# Yosys lists the input ports in the combinational fan-in of every output of
# each unit, and every such path must be listed with its budget in the
# microarchitecture document.
COMB_UNITS := cap seg xcor frac norm stat tc ctx sched q regs fault

.PHONY: comb-paths $(addprefix comb-path-,$(COMB_UNITS))

comb-paths:
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix comb-path-,$(COMB_UNITS))
	@$(PYTHON) syn/comb_paths.py doc/microarchitecture.rst doc/implementation.rst rtl/saw_top.sv \
	  $(foreach u,$(COMB_UNITS),$(BUILD)/comb/saw_$(u).txt)

$(addprefix comb-path-,$(COMB_UNITS)): comb-path-%:
	@mkdir -p $(BUILD)/comb
	@rm -f $(BUILD)/comb/saw_$*.txt
	@SAW_UNIT=saw_$* SAW_FLIST=rtl/saw_default.f SAW_OUT=$(BUILD)/comb/saw_$*.txt \
	  yosys -q -l $(BUILD)/comb/saw_$*.log -c syn/comb_paths.tcl > /dev/null \
	  || { tail -20 $(BUILD)/comb/saw_$*.log; exit 1; }

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A unit testbench lives in dv/unit/<name>/ with files.f (paths from the
# repository top) and the top module tb_<name>. An optional gen.py writes its
# cases into the build folder first. The binary runs from the build folder.
test: test-unit test-top

test-unit: $(addprefix test-unit-,$(UNIT_TESTS))

# The Verilator runtime is built once (dv/top/top.mk) and linked into every
# bench, then linked into the bench's folder as well, where the mutant runs
# look for it. A mutant run brings its own runtime in LOADLIBES.
RUNTIME := $(abspath $(BUILD))/runtime$(if $(RT_NAMES),-cov)
ifeq ($(LOADLIBES),)
UNIT_RUNTIME := runtime
UNIT_LINK    := -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" \
                -LDFLAGS "$(addprefix $(RUNTIME)/,$(addsuffix .o,$(RT_NAMES) verilated_timing verilated_threads verilated))"
endif

runtime:
	@$(MAKE) -s --no-print-directory -f dv/top/top.mk BUILD=$(BUILD) COVERAGE=$(COVERAGE) runtime

# The models build their runtime after that of the benches, which is the same
# folder when both take the same coverage setting
top-runtime: runtime
	@$(MAKE) -s --no-print-directory -f dv/top/top.mk BUILD=$(BUILD) COVERAGE=$(TOP_COVERAGE) runtime

$(addprefix test-unit-,$(UNIT_TESTS)): test-unit-%: $(UNIT_RUNTIME)
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$* || exit 1; fi
	@$(VERILATOR) $(VFLAGS) -f dv/unit/$*/files.f $(COV_FILES) --top-module tb_$* \
	  --Mdir $(BUILD)/unit/$*/$(UNIT_OBJ) -o Vtb $(UNIT_LINK) > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@[ -z "$(UNIT_RUNTIME)" ] || cp -p $(RUNTIME)/verilated*.o $(BUILD)/unit/$*/$(UNIT_OBJ)/
	@cd $(BUILD)/unit/$* && rm -f coverage.dat && \
	  ./$(UNIT_OBJ)/Vtb +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet > run.log 2>&1; rc=$$?; \
	  tail -3 run.log; exit $$rc

test-top:
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(BUILD) COVERAGE=$(TOP_COVERAGE)

top-models:
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(BUILD) COVERAGE=$(TOP_COVERAGE) models

$(addprefix top-model-,$(BUILDS)): top-model-%:
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(BUILD) COVERAGE=$(TOP_COVERAGE) model-$*

test-top-%:
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(BUILD) COVERAGE=$(TOP_COVERAGE) $(subst -,/,$*)

# -----------------------------------------------------------------------------
# Coverage
# -----------------------------------------------------------------------------
# The top-level runs of every set, built with COVERAGE=1, each leave a
# coverage.dat. coverage-report merges them and checks the figures of every
# unit, the exclusions and the cover items of the test plan. make signoff
# runs it last. coverage-unit-report, which closes make ci, reports the data
# of the unit benches alone and holds it to what those benches must give
# without the top level: every bench passed and left its data, every unit and
# cover item is in the data, and every exclusion matches a missed point.
COV_RUNS  := $(filter-out %_total,$(TOP_RUNS) $(SIGNOFF_RUNS))
COV_STEPS := $(UNIT_STEPS) $(addprefix test-top-,$(subst /,-,$(COV_RUNS)))
COV_UNITS := $(foreach u,$(UNIT_TESTS),test-unit-$(u)=$(BUILD)/unit/$(u)/coverage.dat)
COV_DATA  := $(foreach r,$(COV_RUNS),test-top-$(subst /,-,$(r))=$(BUILD)/top/$(r)/coverage.dat) \
             $(COV_UNITS)

STEP_JOBS ?= 2

coverage:
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(CI_JOBS) COVERAGE=1 JOBS=$(STEP_JOBS) $(addprefix ci-step-,$(COV_STEPS)) || true
	@$(MAKE) --no-print-directory coverage-report

# Merges the step=data pairs $(2) into $(BUILD)/$(1) and reports on them,
# with the report options $(3)
define cov_report
@mkdir -p $(BUILD)/$(1) && rm -f $(BUILD)/$(1)/merged.dat
@files=$$(for d in $(foreach p,$(2),$(lastword $(subst =, ,$(p)))); do \
  [ -f $$d ] && echo $$d; done); \
  [ -z "$$files" ] || verilator_coverage --write $(BUILD)/$(1)/merged.dat $$files
@$(PYTHON) dv/cover/cov_report.py --merged $(BUILD)/$(1)/merged.dat --results $(RESULTS) \
  --exclusions dv/cover/exclusions.txt --plan doc/verification.rst \
  --known dv/known_failures.txt --uncovered $(BUILD)/$(1)/uncovered.txt $(3) $(2)
endef

coverage-report:
	$(call cov_report,coverage,$(COV_DATA))

coverage-unit-report:
	$(call cov_report,coverage-unit,$(COV_UNITS),--benches)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
# The mutant builds stay plain when CI runs with COVERAGE=1. A variable set on
# the command line also reaches the environment, so both are cleared.
# mutants-ci runs the sample of CI: for every unit the first row of the table
# that a unit bench must kill, and the first row of each kind of proof.
MUTANTS_CI := M02 M03 M05 M07 M09 M11 M17 M18 M22 M24 M26 M28 M30 M45

mutants:
	@COVERAGE=0 TOP_COVERAGE=0 MAKEFLAGS='$(filter-out COVERAGE=% TOP_COVERAGE=%,$(MAKEFLAGS))' \
	  $(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants $(MUTANT_FLAGS)

mutants-ci:
	@$(MAKE) --no-print-directory mutants MUTANT_FLAGS='$(MUTANT_FLAGS) --ids $(MUTANTS_CI)'

-include formal/formal.mk
-include syn/synth.mk
-include dv/gate/gate.mk

clean:
	rm -rf $(BUILD)
