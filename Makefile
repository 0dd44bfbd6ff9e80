# =============================================================================
# Makefile : lint, elaboration, tests and mutants for Sawyer-UWB
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
PYTHON     ?= python3
VERILATOR  ?= verilator
JOBS       ?= $(shell nproc)

BUILDS     := default small large
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))

VFLAGS     := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
              -Wno-DECLFILENAME -Wno-PINCONNECTEMPTY \
              --x-assign unique --x-initial unique -O2 -j $(JOBS)

.PHONY: all ci lint elab test test-unit test-top mutants clean $(addprefix test-unit-,$(UNIT_TESTS))

all: lint elab test

# -----------------------------------------------------------------------------
# Continuous integration
# -----------------------------------------------------------------------------
# Every step runs. A step named in dv/known_failures.txt is reported as a
# known failure and does not fail the run, so it stays visible in the log.
CI_STEPS := lint elab $(addprefix test-unit-,$(UNIT_TESTS)) test-top mutants

ci:
	@pass=0; fail=0; known=""; \
	for step in $(CI_STEPS); do \
	  echo "ci: === $$step"; \
	  if $(MAKE) --no-print-directory $$step; then pass=$$((pass + 1)); \
	  elif grep -qx "$$step" dv/known_failures.txt 2>/dev/null; then known="$$known $$step"; \
	  else fail=$$((fail + 1)); echo "ci: $$step FAILED"; fi; \
	done; \
	[ -z "$$known" ] || echo "ci: known failures, listed in the README:$$known"; \
	echo "ci: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	@for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall syn/lint_waivers.vlt -f rtl/saw_$$b.f --top-module saw_top || exit 1; \
	  echo "lint: slang $$b"; \
	  slang -f rtl/saw_$$b.f --top saw_top -Weverything -Wno-unused -Wno-padding -Wno-implicit-conv \
	    -Wno-sign-conversion -Wno-width-trunc -Wno-width-expand -Wno-arith-op-mismatch \
	    -Wno-comparison-mismatch -Wno-sign-compare -Wno-bitwise-op-mismatch || exit 1; \
	done

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys $$b"; \
	  bash syn/elab.sh rtl/saw_$$b.f $(BUILD)/elab/$$b.log || exit 1; \
	done

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A unit testbench lives in dv/unit/<name>/ with files.f (paths from the
# repository top) and the top module tb_<name>. An optional gen.py writes its
# cases into the build folder first. The binary runs from the build folder.
test: test-unit test-top

test-unit: $(addprefix test-unit-,$(UNIT_TESTS))

$(addprefix test-unit-,$(UNIT_TESTS)): test-unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$* || exit 1; fi
	@$(VERILATOR) $(VFLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
	  --Mdir $(BUILD)/unit/$*/obj -o Vtb > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@cd $(BUILD)/unit/$* && ./obj/Vtb +verilator+rand+reset+2 +verilator+seed+1 +verilator+quiet > run.log 2>&1; rc=$$?; \
	  tail -3 run.log; exit $$rc

test-top:
	@$(MAKE) --no-print-directory -f dv/top/top.mk BUILD=$(BUILD)

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
mutants:
	@$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
