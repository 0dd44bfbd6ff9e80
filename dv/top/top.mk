# =============================================================================
# top.mk : top-level testbench builds and runs
# =============================================================================

SHELL     := /bin/bash
BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
JOBS      ?= $(shell nproc)
TOP       := $(BUILD)/top

# Runs go in parallel unless the caller already set a job count
ifeq ($(filter -j%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS)
endif

VFLAGS   := --binary --timing --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
            -Wno-DECLFILENAME -Wno-PINCONNECTEMPTY --timescale 1ns/1ps \
            --x-assign unique --x-initial unique -O2 -j $(JOBS)
RUNFLAGS := +verilator+rand+reset+2 +verilator+seed+1

# COVERAGE=1 builds instrumented models into obj-cov, with the cover items of
# dv/cover bound in, and each run leaves its coverage.dat in its folder
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
VFLAGS   += --coverage-line --coverage-expr --coverage-user dv/cover/saw_cov.vlt
COV_FILES := $(wildcard dv/cover/saw_cov_*.sv)
OBJ      := obj-cov
RT_NAMES := verilated_cov verilated_covergroup
else
OBJ      := obj
endif

.DEFAULT_GOAL := all

# -----------------------------------------------------------------------------
# Verilator runtime
# -----------------------------------------------------------------------------
# The runtime is compiled once and linked into every model, unit benches
# included, which saves about 13 s of CPU time per model.
RUNTIME      := $(abspath $(BUILD))/runtime$(if $(RT_NAMES),-cov)
RUNTIME_OBJS := $(addprefix $(RUNTIME)/,$(addsuffix .o,$(RT_NAMES) verilated_timing verilated_threads verilated))
RUNTIME_ARGS := -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" -LDFLAGS "$(RUNTIME_OBJS)"
RUNTIME_SRC  := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/verilated.cpp

.PHONY: runtime
runtime: $(RUNTIME)/verilated.o

# verilated.o is copied last, so that its presence implies the others
$(RUNTIME)/verilated.o: $(RUNTIME_SRC)
	@mkdir -p $(RUNTIME)
	@echo 'module tb_runtime; initial #1 $$finish; endmodule' > $(RUNTIME)/tb_runtime.sv
	@$(VERILATOR) $(VFLAGS) $(RUNTIME)/tb_runtime.sv --top-module tb_runtime \
	  --Mdir $(RUNTIME)/obj -o Vtb > $(RUNTIME)/build.log 2>&1 \
	  || { tail -40 $(RUNTIME)/build.log; exit 1; }
	@cp $(addprefix $(RUNTIME)/obj/,$(addsuffix .o,$(RT_NAMES) verilated_timing verilated_threads)) $(RUNTIME)/ \
	  && cp $(RUNTIME)/obj/verilated.o $(RUNTIME)/

# -----------------------------------------------------------------------------
# Runs, named build/test
# -----------------------------------------------------------------------------
BUILDS := large default mid small

# The 2,000 accuracy pulses of a build run as parallel parts, except in the
# small build, whose single run is short
PARTS_large    := 16
PARTS_default  := 8
PARTS_mid      := 8
ACCURACY_PARTS  = $(addprefix $(1)/accuracy,$(shell seq $(PARTS_$(1))))
PARTED         := large default mid

# Long runs come first in each list, so that they start first
CI_RUNS    := large/four_ports large/site_reset large/one_port \
              default/throughput $(call ACCURACY_PARTS,default) \
              default/four_ports default/site_reset default/errors \
              default/one_port default/stats default/zero default/registers \
              default/edge default/reset \
              mid/four_ports mid/one_port \
              small/accuracy small/one_port
EXTRA_RUNS := large/accuracy default/accuracy mid/accuracy \
              $(addprefix default/fair,3_equal_long 3_skewed_long 4_equal_long) \
              large/fair_equal_long large/fair_skewed_long mid/fair_skewed_long

# Isolation and fairness, cache and scheduling corner cases, site
# containment, contexts that share a template, runs written for cover items,
# and dispatch stops and the real-time room
ISOLATION_RUNS := default/isolation default/fair3_equal default/fair3_skewed \
                  default/fair4_equal default/fair4_skewed default/rt_sites \
                  default/isolation_cold
CORNER_RUNS    := default/swap_prefetch default/cold_neighbour_slow \
                  default/preempt_fill default/preempt_share \
                  default/preempt_repeat default/preempt_next default/swap_job \
                  default/swap_rt_prefetch default/cold_neighbour \
                  default/cold_single_slow default/rt_evict default/rt_admit \
                  default/cap_faults default/ring_full default/cpl_stall
SITE_RUNS      := default/site_lines default/site_pair default/site_enable \
                  default/site_abort default/site_abort_rt \
                  default/site_desc_error default/site_cpl_error \
                  default/site_capture default/site_halt_tready
CACHE_RUNS     := default/isolation_shared default/throughput_shared \
                  default/cache_preempt default/cache_swap_sibling
COVER_RUNS     := default/site_each
SCHED_RUNS     := default/dispatch_rt_wait default/dispatch_bg_pulse \
                  default/rt_room_return
# Warm and cold contexts: touches, swaps around them and around dispatch, a
# site reset beside a cold context, and a bad device beside backlogged sites
WARM_RUNS      := default/bad_device default/warm_swap_dispatch \
                  default/warm_all_cold default/warm_site_reset \
                  default/warm_rt_idle default/warm_swap_touch \
                  default/touch_poison
# Job aborts that land on a pulse in the correlator, running or suspended
ABORT_RUNS     := default/abort_running_watchdog \
                  default/abort_running_fill_error \
                  default/abort_suspended_poison
# A site whose only work is real-time jobs, and admitted real-time jobs whose
# windows come one pulse apart
RT_ADMIT_RUNS  := default/rt_lone_site default/rt_spaced small/rt_spaced
# Results that meet a job abort or a site reset in the drain, and completion
# write errors while pulses wait for ring room
ABORT_STATS_RUNS := default/abort_stats_watchdog small/abort_stats_watchdog \
                    default/abort_stats_site_reset \
                    small/abort_stats_cpl_error default/abort_stats_cpl_wrap
CI_RUNS        := $(ISOLATION_RUNS) $(CI_RUNS) $(CORNER_RUNS) $(SITE_RUNS) \
                  $(CACHE_RUNS) $(COVER_RUNS) $(SCHED_RUNS) $(WARM_RUNS) \
                  $(ABORT_RUNS) $(RT_ADMIT_RUNS) $(ABORT_STATS_RUNS)

# Sign-off runs outside CI: the accuracy parts of the mid and large builds,
# isolation and fairness in those builds, and the share runs over the 10^6
# cycles of the requirement, with a flooding port and with a bad device
LONG_RUNS      := default/fair4_skewed_long default/bad_device_long \
                  $(call ACCURACY_PARTS,large) \
                  large/isolation large/isolation_cold large/rt_sites \
                  large/fair_equal \
                  large/fair_skewed $(call ACCURACY_PARTS,mid) mid/fair_equal \
                  mid/fair_skewed

SOURCES := $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv dv/top/*.sv dv/top/*.svh dv/top/files.f) \
           $(if $(RT_NAMES),$(wildcard dv/cover/saw_cov*))

.PHONY: all long extra $(CI_RUNS) $(LONG_RUNS) $(EXTRA_RUNS) $(addsuffix /accuracy_total,$(PARTED))

all: $(CI_RUNS)

long: $(LONG_RUNS)

extra: $(EXTRA_RUNS)

define BUILD_RULE
$(TOP)/$(1)/$(OBJ)/Vtb: $(SOURCES) $(RUNTIME)/verilated.o
	@mkdir -p $(TOP)/$(1)
	@echo "top: building $(1)"
	@$(VERILATOR) $(VFLAGS) -f rtl/saw_$(1).f -f dv/top/files.f $(COV_FILES) --top-module tb_top \
	  --Mdir $(TOP)/$(1)/$(OBJ) -o Vtb $(RUNTIME_ARGS) > $(TOP)/$(1)/build.log 2>&1 \
	  || { tail -40 $(TOP)/$(1)/build.log; exit 1; }
endef

# The model checks itself once after each change, ahead of every run
MODEL_OK := $(TOP)/model.ok

$(MODEL_OK): dv/model/saw_model.py
	@mkdir -p $(TOP)
	@$(PYTHON) dv/model/saw_model.py --selftest > $(TOP)/model.log 2>&1 \
	  || { cat $(TOP)/model.log; exit 1; }
	@touch $@

# Generate, simulate, then check the dumped records against float64
define RUN_RULE
$(1): $(TOP)/$(word 1,$(subst /, ,$(1)))/$(OBJ)/Vtb $(MODEL_OK)
	@rm -rf $(TOP)/$(1) && mkdir -p $(TOP)/$(1)
	@$(PYTHON) dv/top/gen_top.py --build rtl/saw_$(word 1,$(subst /, ,$(1))).f \
	  --test $(word 2,$(subst /, ,$(1))) --out $(TOP)/$(1) \
	  $(if $(PARTS_$(word 1,$(subst /, ,$(1)))),--parts $(PARTS_$(word 1,$(subst /, ,$(1))))) \
	  > $(TOP)/$(1)/gen.log 2>&1 \
	  || { cat $(TOP)/$(1)/gen.log; exit 1; }
	@cd $(TOP)/$(1) && start=$$$$SECONDS; \
	  ../$(OBJ)/Vtb +test=$(word 2,$(subst /, ,$(1))) $(RUNFLAGS) > run.log 2>&1; rc=$$$$?; \
	  grep -E 'FAIL|%Error|%Fatal' run.log | head -20; \
	  grep -E '^tb_top ' run.log | sed 's|^|$(word 1,$(subst /, ,$(1))) |'; \
	  echo "top: $(1) ran in $$$$((SECONDS - start)) s"; exit $$$$rc
	@$(PYTHON) dv/top/check_top.py $(TOP)/$(1) | tee $(TOP)/$(1)/check.log; \
	  exit $$$${PIPESTATUS[0]}
endef

# Pulses and worst error over the parts of a build, read from their checks
define TOTAL_RULE
$(1)/accuracy_total:
	@awk -v parts=$(PARTS_$(1)) -v least=2000 ' \
	  /valid pulse records/ { n += $$$$3; if ($$$$12 + 0 > worst) worst = $$$$12 + 0; \
	    if ($$$$14 == "0") good++ } \
	  END { if (n < least) print "top: $(1) accuracy FAIL fewer than " least " pulses"; \
	    printf "top: $(1) accuracy: %d pulses, worst |rho - float64| = %.3g, %d passed, %d failed\n", \
	      n, worst, good, parts - good; exit !(good == parts && n >= least) }' \
	  $(addsuffix /check.log,$(addprefix $(TOP)/,$(call ACCURACY_PARTS,$(1)))) /dev/null
endef

$(foreach b,$(BUILDS),$(eval $(call BUILD_RULE,$(b))))
$(foreach r,$(CI_RUNS) $(LONG_RUNS) $(EXTRA_RUNS),$(eval $(call RUN_RULE,$(r))))
$(foreach b,$(PARTED),$(eval $(call TOTAL_RULE,$(b))))

# -----------------------------------------------------------------------------
# Lists and models for the main Makefile
# -----------------------------------------------------------------------------
# The accuracy total of a build follows the set that holds its parts
TOTALS = $(foreach b,$(PARTED),$(if $(filter $(b)/accuracy1,$(1)),$(b)/accuracy_total))

.PHONY: list-ci list-signoff models $(addprefix model-,$(BUILDS))
list-ci:
	@echo $(CI_RUNS) $(call TOTALS,$(CI_RUNS))

list-signoff:
	@echo $(LONG_RUNS) $(EXTRA_RUNS) $(call TOTALS,$(LONG_RUNS))

models: $(addprefix model-,$(BUILDS))

$(addprefix model-,$(BUILDS)): model-%: $(TOP)/%/$(OBJ)/Vtb
