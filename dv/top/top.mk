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

# -----------------------------------------------------------------------------
# Runs, named build/test
# -----------------------------------------------------------------------------
# The 2,000 accuracy pulses of the default build run as eight parallel parts
ACCURACY_PARTS := $(addprefix default/accuracy,1 2 3 4 5 6 7 8)
CI_RUNS    := default/one_port default/stats default/four_ports default/zero \
              default/registers default/site_reset default/edge default/errors \
              default/reset default/throughput $(ACCURACY_PARTS) \
              small/one_port small/accuracy
EXTRA_RUNS := default/accuracy large/one_port large/accuracy

# Isolation and fairness, cache and scheduling corner cases, site containment
ISOLATION_RUNS :=
CORNER_RUNS    :=
SITE_RUNS      :=
CI_RUNS        += $(ISOLATION_RUNS) $(CORNER_RUNS) $(SITE_RUNS)
BUILDS     := default small large

SOURCES := $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv dv/top/*.sv dv/top/*.svh dv/top/files.f)

.PHONY: all extra $(CI_RUNS) $(EXTRA_RUNS)

all: $(CI_RUNS)

extra: $(EXTRA_RUNS)

define BUILD_RULE
$(TOP)/$(1)/obj/Vtb: $(SOURCES)
	@mkdir -p $(TOP)/$(1)
	@echo "top: building $(1)"
	@$(VERILATOR) $(VFLAGS) -f rtl/saw_$(1).f -f dv/top/files.f --top-module tb_top \
	  --Mdir $(TOP)/$(1)/obj -o Vtb > $(TOP)/$(1)/build.log 2>&1 \
	  || { tail -40 $(TOP)/$(1)/build.log; exit 1; }
endef

# Generate, simulate, then check the dumped records against float64
define RUN_RULE
$(1): $(TOP)/$(word 1,$(subst /, ,$(1)))/obj/Vtb
	@rm -rf $(TOP)/$(1) && mkdir -p $(TOP)/$(1)
	@$(PYTHON) dv/top/gen_top.py --build rtl/saw_$(word 1,$(subst /, ,$(1))).f \
	  --test $(word 2,$(subst /, ,$(1))) --out $(TOP)/$(1) > $(TOP)/$(1)/gen.log 2>&1 \
	  || { cat $(TOP)/$(1)/gen.log; exit 1; }
	@cd $(TOP)/$(1) && start=$$$$SECONDS; \
	  ../obj/Vtb +test=$(word 2,$(subst /, ,$(1))) $(RUNFLAGS) > run.log 2>&1; rc=$$$$?; \
	  grep -E 'FAIL|%Error|%Fatal' run.log | head -20; \
	  grep -E '^tb_top ' run.log | sed 's|^|$(word 1,$(subst /, ,$(1))) |'; \
	  echo "top: $(1) ran in $$$$((SECONDS - start)) s"; exit $$$$rc
	@$(PYTHON) dv/top/check_top.py $(TOP)/$(1)
endef

$(foreach b,$(BUILDS),$(eval $(call BUILD_RULE,$(b))))
$(foreach r,$(CI_RUNS) $(EXTRA_RUNS),$(eval $(call RUN_RULE,$(r))))

# -----------------------------------------------------------------------------
# Lists and models for the main Makefile
# -----------------------------------------------------------------------------
.PHONY: list-ci models
list-ci:
	@echo $(CI_RUNS)

models: $(TOP)/default/obj/Vtb $(TOP)/small/obj/Vtb
