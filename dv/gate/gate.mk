# =============================================================================
# gate.mk : gate-level runs of synthesized units under their own benches
# =============================================================================

GATE_UNITS  := fault sched q
# Units with their own target that make gate leaves out, listed with the
# reason in the known issues
GATE_OTHER  := regs stat
GATE        := $(BUILD)/gate
GATE_CELLS   = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIBS    = $(wildcard $(GATE_CELLS)/asap7sc7p5t_*_RVT_*.v)
GATE_RESULTS = $(SYN_WORK)/results/asap7
GATE_CYCLES ?= 0
GATE_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
               --x-assign unique --x-initial unique -O2 -j $(JOBS)
# Both benches start from zero, because the start values would otherwise take
# numbers from the generator of the bench and the two traces would differ
GATE_RUN    := +verilator+rand+reset+0 +verilator+seed+1 +verilator+quiet
# Testbench files of a unit, with the checkers that it binds to the unit, and
# the files of the netlist bench, which keeps the RTL of the other modules that
# the testbench instantiates
GATE_FILES   = $(shell grep -v '^+' dv/unit/$(1)/files.f)
GATE_BENCH   = $(filter-out rtl/%,$(call GATE_FILES,$(1)))
GATE_KEEP    = $(filter-out rtl/units/saw_$(1).sv rtl/units/saw_$(1)_%.sv,$(call GATE_FILES,$(1)))

.PHONY: gate $(addprefix gate-,$(GATE_UNITS) $(GATE_OTHER))

# The netlists are results of the flow, kept like the files made from them
.PRECIOUS: $(GATE_RESULTS)/saw_%/default/1_2_yosys.v $(GATE)/%/netlist.v $(GATE)/%/gate_ports.svh \
  $(GATE)/%/trace.sv $(GATE)/%/shell.sv $(GATE)/%/state.sv

gate: $(addprefix gate-,$(GATE_UNITS))

# -----------------------------------------------------------------------------
# Netlists
# -----------------------------------------------------------------------------
# The benches run the default build, so its netlist is used whatever
# SYN_BUILD says. A unit is synthesized again when its sources change.
.SECONDEXPANSION:
$(GATE_RESULTS)/saw_%/default/1_2_yosys.v: rtl/saw_pkg.sv $$(wildcard rtl/common/*.sv) \
    rtl/units/saw_%.sv $$(wildcard rtl/units/saw_$$*_*.sv)
	@$(MAKE) --no-print-directory synth-flow-$* SYN_BUILD=default
	@test -s $@ || { echo "gate: no netlist $@"; exit 1; }

# The netlist module is renamed, so that the generated shell takes the unit's
# own name and port list
$(GATE)/%/netlist.v: $(GATE_RESULTS)/saw_%/default/1_2_yosys.v
	@mkdir -p $(@D)
	@sed 's/^module saw_$*(/module saw_$*_netlist(/' $< > $@
	@grep -q '^module saw_$*_netlist(' $@ || { echo "gate: saw_$* not found in $<"; exit 1; }

$(GATE)/%/gate_ports.svh: $(GATE)/%/netlist.v dv/gate/ports.awk
	@awk -f dv/gate/ports.awk $< > $@

# -----------------------------------------------------------------------------
# Port trace, state trace and netlist shell, generated from the unit's RTL
# -----------------------------------------------------------------------------
# The port trace is bound to the unit in both benches. The shell takes the
# unit's name and ports around the netlist, and rebuilds from the netlist's
# flops the registers that the bench and its bound checkers read inside the
# unit. The state trace, bound to the bench, hashes those registers at every
# rising edge, so a register rebuilt wrongly fails the run.
$(GATE)/%/trace.sv: rtl/units/saw_%.sv dv/gate/gate_shell.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/gate/gate_shell.py trace saw_$* $< $@

$(GATE)/%/state.sv: rtl/units/saw_%.sv $$(call GATE_BENCH,$$*) dv/gate/gate_shell.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/gate/gate_shell.py state saw_$* $< $@ --bench $(call GATE_BENCH,$*)

$(GATE)/%/shell.sv: rtl/units/saw_%.sv $(GATE)/%/netlist.v $$(call GATE_BENCH,$$*) dv/gate/gate_shell.py
	@$(PYTHON) dv/gate/gate_shell.py shell saw_$* $< $@ --netlist $(GATE)/$*/netlist.v \
	  --bench $(call GATE_BENCH,$*)

# -----------------------------------------------------------------------------
# Benches on the RTL and on the netlist, replay in Icarus
# -----------------------------------------------------------------------------
# Both benches carry the same port trace, bound to the unit by name, and the
# same state trace, bound to the bench. Both are built with SAW_GATE, which
# leaves out what a netlist cannot serve, the checks of assertion state and
# the stimulus that forces a register inside the unit, so that both runs drive
# the same inputs. These parts run on the RTL in the unit tests.
GATE_TRACE = dv/gate/saw_gate_trace.sv $(GATE)/$*/trace.sv $(GATE)/$*/state.sv

$(GATE)/%/rtl/Vtb: dv/unit/$$*/files.f $$(shell grep -v '^+' dv/unit/$$*/files.f) \
    dv/gate/saw_gate_trace.sv $(GATE)/%/trace.sv $(GATE)/%/state.sv | runtime
	@mkdir -p $(GATE)/$*
	@diff <(grep '^+define' dv/unit/$*/files.f) <(grep '^+define' rtl/saw_default.f) > /dev/null \
	  || { echo "gate: the bench of saw_$* does not run the default build"; exit 1; }
	@echo "gate: building saw_$* RTL"
	@$(VERILATOR) $(GATE_VFLAGS) +define+SAW_GATE -f dv/unit/$*/files.f $(GATE_TRACE) --top-module tb_$* \
	  --Mdir $(GATE)/$*/rtl -o Vtb $(UNIT_LINK) > $(GATE)/$*/rtl_build.log 2>&1 \
	  || { tail -40 $(GATE)/$*/rtl_build.log; exit 1; }

$(GATE)/%/obj/Vtb: $(GATE)/%/netlist.v $(GATE)/%/shell.sv dv/gate/saw_gate_trace.sv \
    $(GATE)/%/trace.sv $(GATE)/%/state.sv $$(call GATE_KEEP,$$*) | runtime
	@test -n "$(GATE_LIBS)" || { echo "gate: no ASAP7 cell models in $(GATE_CELLS)"; exit 1; }
	@echo "gate: building saw_$* netlist"
	@$(VERILATOR) $(GATE_VFLAGS) +define+SAW_GATE $(shell grep '^+define' dv/unit/$*/files.f) \
	  $(filter rtl/%,$(call GATE_KEEP,$*)) $< $(GATE)/$*/shell.sv $(GATE_TRACE) $(call GATE_BENCH,$*) $(GATE_LIBS) \
	  --top-module tb_$* --Mdir $(GATE)/$*/obj -o Vtb $(UNIT_LINK) > $(GATE)/$*/build.log 2>&1 \
	  || { tail -40 $(GATE)/$*/build.log; exit 1; }

$(GATE)/%/replay.vvp: $(GATE)/%/netlist.v $(GATE)/%/gate_ports.svh dv/gate/tb_gate.sv
	@test -n "$(GATE_LIBS)" || { echo "gate: no ASAP7 cell models in $(GATE_CELLS)"; exit 1; }
	@iverilog -g2012 -I$(GATE)/$* -o $@ $< dv/gate/tb_gate.sv $(GATE_LIBS) \
	  $(GATE_CELLS)/empty.v > $(GATE)/$*/replay_build.log 2>&1 \
	  || { grep -v 'Timing checks' $(GATE)/$*/replay_build.log | tail -20; exit 1; }

# The bench must pass on the RTL and on the netlist, and the two port traces
# and the two state traces must be equal in every cycle. The replay then
# drives the netlist, started from X, with the inputs of the RTL run and fails
# on any unknown output after reset or any output that differs from the RTL.
$(addprefix gate-,$(GATE_UNITS) $(GATE_OTHER)): gate-%: $(GATE)/%/rtl/Vtb $(GATE)/%/obj/Vtb $(GATE)/%/replay.vvp
	@cd $(GATE)/$* && rm -f rtl_trace.txt gate_trace.txt rtl_state.txt gate_state.txt && \
	  ./rtl/Vtb $(GATE_RUN) +gate_trace=rtl_trace.txt +gate_state=rtl_state.txt > rtl_bench.log 2>&1; \
	  rc=$$?; echo "gate: saw_$* RTL bench: $$(grep -E 'passed, [0-9]+ failed' rtl_bench.log | tail -1)"; \
	  [ $$rc -eq 0 ] || { tail -20 rtl_bench.log; exit 1; }
	@cd $(GATE)/$* && ./obj/Vtb $(GATE_RUN) > bench.log 2>&1; \
	  rc=$$?; echo "gate: saw_$* netlist bench: $$(grep -E 'passed, [0-9]+ failed' bench.log | tail -1)"; \
	  [ $$rc -eq 0 ] || { tail -20 bench.log; exit 1; }
	@cd $(GATE)/$* && cycles=$$(($$(wc -l < rtl_trace.txt) - 1)) && \
	  if cmp -s rtl_trace.txt gate_trace.txt; then \
	    echo "gate: saw_$* traces: $$cycles cycles, every port equal"; \
	  else echo "gate: saw_$* traces: FAIL, $$(cmp rtl_trace.txt gate_trace.txt 2>&1 | head -1)"; exit 1; fi
	@cd $(GATE)/$* && cycles=$$(($$(wc -l < rtl_state.txt) - 1)) && \
	  registers=$$(($$(head -1 rtl_state.txt | wc -w) - 1)) && \
	  if [ "$$cycles" -gt 0 ] && cmp -s rtl_state.txt gate_state.txt; then \
	    echo "gate: saw_$* state: $$cycles cycles, registers read inside the unit equal ($$registers)"; \
	  else echo "gate: saw_$* state: FAIL, $$(cmp rtl_state.txt gate_state.txt 2>&1 | head -1)"; exit 1; fi
	@cd $(GATE)/$* && vvp -n replay.vvp +trace=rtl_trace.txt +cycles=$(GATE_CYCLES) > replay.log 2>&1; \
	  rc=$$?; grep '^gate:' replay.log | sed 's/^gate:/gate: saw_$* replay:/'; exit $$rc
