# =============================================================================
# synth.mk : synthesis, timing and layout on ASAP7
# =============================================================================

FLOW_HOME ?=
SYN_BUILD ?= default
SYN_ROOT  ?= $(CURDIR)
SYN_WORK  ?= $(abspath $(BUILD)/syn)
SYN_CORES ?= 2

SYN_UNITS := sched q regs fault stat frac cap seg ctx norm tc xcor

# saw_cap is placed once per port, every other unit once
SYN_PORTS  := $(shell sed -n 's/^+define+SAW_NUM_PORTS=//p' rtl/saw_$(SYN_BUILD).f)
SYN_COPIES := $(foreach u,$(SYN_UNITS),$(u):$(if $(filter cap,$(u)),$(SYN_PORTS),1))

SYN_FLOW = $(if $(FLOW_HOME),,$(error FLOW_HOME must name the flow folder of the OpenROAD flow scripts)) \
  $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYN_ROOT)/syn/config.mk SAW_ROOT=$(SYN_ROOT) \
  SAW_BUILD=$(SYN_BUILD) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)

SYN_TIMING  = $(SYN_FLOW) run RUN_SCRIPT=$(SYN_ROOT)/syn/report_timing.tcl
SYN_REPORTS = $(SYN_WORK)/reports/asap7
SYN_REPORT  = $(SYN_REPORTS)/saw_$(1)/$(SYN_BUILD)/timing_$(2).txt
SYN_SUMMARY = $(PYTHON) syn/synth_summary.py $(SYN_REPORTS) $(SYN_BUILD)

.PHONY: synth synth-summary pnr $(addprefix synth-unit-,$(SYN_UNITS)) \
  $(addprefix synth-flow-,$(SYN_UNITS))

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# -----------------------------------------------------------------------------
# The default build is too large for one Yosys run in 24 GiB, so every unit is
# synthesized at full size on its own and the summary adds them up. A missing
# report, an unread figure or a failing endpoint fails the target.
synth:
	@$(MAKE) --no-print-directory -k $(addprefix synth-flow-,$(SYN_UNITS)); \
	  $(SYN_SUMMARY) $(SYN_COPIES)

synth-summary:
	@$(SYN_SUMMARY) $(SYN_COPIES)

$(addprefix synth-unit-,$(SYN_UNITS)): synth-unit-%: synth-flow-%
	@$(SYN_SUMMARY) $(filter $*:%,$(SYN_COPIES))

$(addprefix synth-flow-,$(SYN_UNITS)): synth-flow-%:
	@mkdir -p $(SYN_WORK)
	@echo "synth: saw_$* ($(SYN_BUILD)) started $$(date -u +%H:%M)"
	@rm -f $(call SYN_REPORT,$*,synth)
	@$(SYN_FLOW) SAW_TOP=saw_$* clean_synth > /dev/null 2>&1 || true
	@$(SYN_FLOW) SAW_TOP=saw_$* synth > $(SYN_WORK)/saw_$*.synth.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/saw_$*.synth.log; exit 1; }
	@$(SYN_TIMING) SAW_TOP=saw_$* RUN_LOG_NAME_STEM=timing_synth \
	  > $(SYN_WORK)/saw_$*.timing.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/saw_$*.timing.log; exit 1; }
	@echo "synth: saw_$* done $$(date -u +%H:%M)"

# -----------------------------------------------------------------------------
# Paths through several units
# -----------------------------------------------------------------------------
# Every combinational path that make comb-paths finds is timed from register
# to register across the joined netlists of a group at the slow corner. A
# group is a list of units joined by "+", taken from their synth-flow runs
# and joined as saw_top joins them, with a block output as the far end where
# saw_top drives one. The groups must together hold both ends of every path.
# A missing netlist, a path timed in no group, a group that times nothing or
# a negative slack fails the target.
CHAIN_GROUPS ?= xcor+frac+ctx+sched+fault+regs+norm+seg+stat \
                q+ctx+fault tc+ctx+fault+frac cap+seg+fault
CHAIN_WORK    = $(SYN_WORK)/chain
CHAIN_UNITS   = $(subst +, ,$(1))
CHAIN_NETS    = $(foreach u,$(call CHAIN_UNITS,$(1)),$(SYN_WORK)/results/asap7/saw_$(u)/$(SYN_BUILD)/1_2_yosys.v)

.PHONY: chain-timing $(addprefix chain-group-,$(CHAIN_GROUPS))

chain-timing: comb-paths
	@rm -rf $(CHAIN_WORK) && mkdir -p $(CHAIN_WORK)
	@for f in $(BUILD)/comb/saw_*.txt; do \
	  awk 'NR == 1 { unit = $$2 } $$1 == "path" { print unit, $$2, $$3 }' $$f; \
	done > $(CHAIN_WORK)/paths.txt
	@$(MAKE) --no-print-directory $(addprefix chain-group-,$(CHAIN_GROUPS))
	@cat $(foreach g,$(CHAIN_GROUPS),$(CHAIN_WORK)/$(g)/chains.txt) | grep -v '^open'
	@missing=$$(while read unit input output; do \
	  grep -qs "^path $$unit $$input $$output " $(CHAIN_WORK)/*/chains.txt \
	    || echo "$$unit $$input -> $$output"; done < $(CHAIN_WORK)/paths.txt); \
	  [ -z "$$missing" ] || { echo "chain-timing: FAIL: not timed in any group:"; \
	    echo "$$missing"; exit 1; }
	@! grep -q 'slack -' $(CHAIN_WORK)/*/chains.txt || { echo "chain-timing: FAIL: negative slack"; exit 1; }
	@echo "chain-timing: $$(wc -l < $(CHAIN_WORK)/paths.txt) paths timed in $(words $(CHAIN_GROUPS)) groups"

$(addprefix chain-group-,$(CHAIN_GROUPS)): chain-group-%:
	@mkdir -p $(CHAIN_WORK)/$*
	@for n in $(call CHAIN_NETS,$*); do [ -f $$n ] || { echo "chain-timing: FAIL: no netlist $$n"; exit 1; }; done
	@$(PYTHON) syn/chain_top.py rtl/saw_top.sv saw_chain $(call CHAIN_NETS,$*) > $(CHAIN_WORK)/$*/saw_chain.v
	@libs=$$($(SYN_FLOW) SAW_TOP=saw_$(firstword $(call CHAIN_UNITS,$*)) print-WC_LIB_FILES \
	  | sed -n 's/^WC_LIB_FILES: *//p'); [ -n "$$libs" ] || { echo "chain-timing: no Liberty files"; exit 1; }; \
	  SAW_LIBS="$$libs" SAW_NETLISTS="$(call CHAIN_NETS,$*)" SAW_CHAIN_TOP=$(CHAIN_WORK)/$*/saw_chain.v \
	  SAW_INSTANCES="$(foreach u,$(call CHAIN_UNITS,$*),u_$(u))" SAW_SDC=syn/constraint.sdc \
	  SAW_PATHS=$(CHAIN_WORK)/paths.txt SAW_OUT=$(CHAIN_WORK)/$*/chains.txt \
	  sta -no_init -no_splash -exit syn/chain_timing.tcl > $(CHAIN_WORK)/$*/sta.log 2>&1 \
	  || { tail -20 $(CHAIN_WORK)/$*/sta.log; exit 1; }
	@grep -q '^timed [1-9]' $(CHAIN_WORK)/$*/chains.txt \
	  || { echo "chain-timing: FAIL: group $* times no path"; exit 1; }
	@echo "chain-timing: group $* $$(grep -c '^path' $(CHAIN_WORK)/$*/chains.txt) paths, $$(grep '^worst' $(CHAIN_WORK)/$*/chains.txt)"

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# The stock flow runs to the final, filled layout, one unit at a time, and the
# summary then reads the reports of every layout in the list. An entry is
# <module>@<build>, where the module is saw_<module>. Units above about 70,000
# cells are laid out from the small build, and the correlator, the normalizer
# and the cache from their submodules. The MAC array takes a reduced build of
# syn/config.mk with fewer lag rows (implementation document, section 6).
PNR_LIST ?= fault@default sched@default q@default regs@default frac@default \
            seg@default cap@default stat@default ctx@small \
            xcor_seq@default xcor_win@default xcor_array@lag1 \
            norm_finish@small norm_peak@small \
            tc_repl@default tc_mshr@default tc_lookup@default

PNR_TARGETS := $(addprefix pnr-,$(PNR_LIST))
PNR_SUMMARY  = $(PYTHON) syn/pnr_summary.py $(SYN_WORK) $(1)
PNR_TOP      = saw_$(firstword $(subst @, ,$(1)))
PNR_BUILD    = $(lastword $(subst @, ,$(1)))

.PHONY: pnr pnr-summary $(PNR_TARGETS) $(addprefix synth-pnr-,$(PNR_LIST))

pnr:
	@$(MAKE) --no-print-directory -k $(PNR_TARGETS); $(call PNR_SUMMARY,$(PNR_LIST))

pnr-summary:
	@$(call PNR_SUMMARY,$(PNR_LIST))

$(PNR_TARGETS): pnr-%:
	@mkdir -p $(SYN_WORK)
	@echo "pnr: $* started $$(date -u +%H:%M)"
	@$(SYN_FLOW) SAW_TOP=$(call PNR_TOP,$*) SAW_BUILD=$(call PNR_BUILD,$*) \
	  finish > $(SYN_WORK)/$*.pnr.log 2>&1 || { tail -30 $(SYN_WORK)/$*.pnr.log; exit 1; }
	@$(SYN_TIMING) SAW_TOP=$(call PNR_TOP,$*) SAW_BUILD=$(call PNR_BUILD,$*) \
	  SAW_SIGNOFF=1 RUN_LOG_NAME_STEM=timing_final > $(SYN_WORK)/$*.final.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.final.log; exit 1; }
	@$(call PNR_SUMMARY,$*)

# Synthesis and timing of one entry, whose netlist the layout then takes
$(addprefix synth-pnr-,$(PNR_LIST)): synth-pnr-%:
	@mkdir -p $(SYN_WORK)
	@echo "synth: $* started $$(date -u +%H:%M)"
	@rm -f $(SYN_REPORTS)/$(call PNR_TOP,$*)/$(call PNR_BUILD,$*)/timing_synth.txt
	@$(SYN_FLOW) SAW_TOP=$(call PNR_TOP,$*) SAW_BUILD=$(call PNR_BUILD,$*) clean_synth \
	  > /dev/null 2>&1 || true
	@$(SYN_FLOW) SAW_TOP=$(call PNR_TOP,$*) SAW_BUILD=$(call PNR_BUILD,$*) synth \
	  > $(SYN_WORK)/$*.synth.log 2>&1 || { tail -30 $(SYN_WORK)/$*.synth.log; exit 1; }
	@$(SYN_TIMING) SAW_TOP=$(call PNR_TOP,$*) SAW_BUILD=$(call PNR_BUILD,$*) \
	  RUN_LOG_NAME_STEM=timing_synth > $(SYN_WORK)/$*.timing.log 2>&1 \
	  || { tail -30 $(SYN_WORK)/$*.timing.log; exit 1; }
	@echo "synth: $* done $$(date -u +%H:%M)"
	@$(PYTHON) syn/synth_summary.py $(SYN_REPORTS) $(call PNR_BUILD,$*) \
	  $(firstword $(subst @, ,$*))
