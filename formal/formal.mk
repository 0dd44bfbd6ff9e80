# =============================================================================
# formal.mk : SymbiYosys proofs of the block's obligations
# =============================================================================

FORMAL_MK      := $(lastword $(MAKEFILE_LIST))
BUILD          ?= build
SBY            ?= sby
JOBS           ?= $(shell nproc)
FORMAL_JOBS    ?= $(JOBS)
FORMAL_TIMEOUT ?= 2400

# -----------------------------------------------------------------------------
# Proof lists
# -----------------------------------------------------------------------------
# An entry names task <task> of formal/<folder>/<folder>.sby as <folder>.<task>.
# FORMAL_CI runs with make formal, and FORMAL_SLOW holds the proofs that do
# not fit the CI time and run with make formal-slow. Both run in make signoff.
# A task of a configuration that neither list names fails both runs as
# UNLISTED.
FORMAL_CI   := seg_refs.bmc \
               seg_refs.prove8 \
               sched_wait.sites2 \
               sched_wait.steady2 \
               sched_wait.borrow2_cover \
               tc_lru.prove \
               tc_preempt.lemma \
               tc_preempt.state \
               tc_preempt.order \
               tc_preempt.link \
               tc_preempt.back0 \
               tc_preempt.back1 \
               tc_preempt.back2 \
               tc_preempt.back3 \
               tc_preempt.back4 \
               tc_preempt.back5 \
               tc_preempt.back6 \
               tc_preempt.back7 \
               tc_preempt.prove4 \
               tc_owner.prove \
               tc_exclusive.bmc \
               tc_exclusive.cover \
               tc_exclusive_small.prove \
               tc_exclusive_small.prove8 \
               tc_exclusive_small.cover \
               xcor_slot.small \
               xcor_slot.default \
               xcor_slot.large \
               rr_arb.n4 \
               rr_arb.n16 \
               rr_arb.n32

FORMAL_SLOW := sched_wait.sites2_alone \
               sched_wait.sites2_drops \
               sched_wait.sites2_weights \
               sched_wait.sites2_light \
               sched_wait.sites3_light \
               sched_wait.sites2_full_bmc \
               sched_wait.steady3 \
               sched_wait.steady4 \
               sched_wait.borrow2 \
               sched_wait.borrow2_induct \
               tc_exclusive.prove \
               tc_exclusive.pdr

# The proofs of FORMAL_CI that took two CPU minutes or more in their last
# runs. make ci runs the others with make formal-quick.
FORMAL_LONG  := seg_refs.bmc \
                seg_refs.prove8 \
                sched_wait.sites2 \
                sched_wait.steady2 \
                tc_lru.prove \
                tc_preempt.lemma \
                tc_exclusive.bmc \
                tc_exclusive.cover
FORMAL_QUICK := $(filter-out $(FORMAL_LONG),$(FORMAL_CI))

FORMAL_ALL  := $(foreach f,$(sort $(wildcard formal/*/*.sby)),$(addprefix \
                 $(basename $(notdir $(f))).,$(shell sed -n '/^\[tasks\]/,/^\[/{/^[A-Za-z0-9_]/p}' \
                 $(f) | awk '{print $$1}')))

FORMAL_UNLISTED := $(filter-out $(FORMAL_CI) $(FORMAL_SLOW),$(FORMAL_ALL))

FORMAL_TARGETS := $(addprefix formal-,$(sort $(FORMAL_ALL) $(FORMAL_CI) $(FORMAL_SLOW)))

.PHONY: formal formal-slow formal-quick formal-summary formal-slow-summary formal-list $(FORMAL_TARGETS)

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
# One line per proof of $(1) with its engine, kind, depth or "unbounded",
# result and time, from the result lines the last runs left. A proof without
# a result line counts as MISSING, and a task that no list names as UNLISTED.
FORMAL_ROW := '%-26s %-14s %-16s %-10s %-8s %8s %8s\n'

define formal_table
pass=0; fail=0; cpu=0; \
printf $(FORMAL_ROW) proof engine kind depth result cpu_s wall_s; \
for p in $(1); do \
  r=$(BUILD)/formal/$$p.result; \
  if [ -f $$r ]; then line=$$(cat $$r); else line=$$(printf $(FORMAL_ROW) $$p - - - MISSING 0 0); fi; \
  echo "$$line"; \
  set -- $$line; \
  if [ $$# -eq 7 ] && [ "$$5" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
  case "$$6" in ''|*[!0-9]*) ;; *) cpu=$$((cpu + $$6)) ;; esac; \
done; \
for p in $(FORMAL_UNLISTED); do \
  printf $(FORMAL_ROW) $$p - - - UNLISTED 0 0; fail=$$((fail + 1)); \
done; \
echo "formal: $$cpu s CPU ($$(awk "BEGIN {printf \"%.1f\", $$cpu / 60}") CPU minutes)"; \
echo "formal: $$pass passed, $$fail failed"; \
[ $$fail -eq 0 ]
endef

# Runs the proofs of $(1), at most FORMAL_JOBS solver processes at a time,
# then prints their table
define formal_run
mkdir -p $(BUILD)/formal; \
rm -f $(patsubst %,$(BUILD)/formal/%.result,$(1)); \
$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) -f $(FORMAL_MK) BUILD=$(BUILD) \
  $(addprefix formal-,$(1)); \
$(call formal_table,$(1))
endef

formal:
	@$(call formal_run,$(FORMAL_CI))

formal-slow:
	@$(call formal_run,$(FORMAL_SLOW))

formal-quick:
	@$(call formal_run,$(FORMAL_QUICK))

formal-summary:
	@$(call formal_table,$(FORMAL_CI))

formal-slow-summary:
	@$(call formal_table,$(FORMAL_SLOW))

formal-list:
	@echo "ci: $(FORMAL_CI)"
	@echo "quick: $(FORMAL_QUICK)"
	@echo "slow: $(FORMAL_SLOW)"
	@echo "unlisted: $(FORMAL_UNLISTED)"

# Every listed task of one cache proof folder
.PHONY: formal-tc_lru formal-tc_preempt formal-tc_owner formal-tc_exclusive \
        formal-tc_exclusive_small
formal-tc_lru: formal-tc_lru.prove
formal-tc_preempt: $(addprefix formal-,$(filter tc_preempt.%,$(FORMAL_CI)))
formal-tc_owner: formal-tc_owner.prove
formal-tc_exclusive: formal-tc_exclusive.bmc formal-tc_exclusive.cover
formal-tc_exclusive_small: formal-tc_exclusive_small.prove formal-tc_exclusive_small.prove8 \
                           formal-tc_exclusive_small.cover

# -----------------------------------------------------------------------------
# One proof
# -----------------------------------------------------------------------------
# A proof passes only when sby reports PASS. FAIL, ERROR, UNKNOWN and a time-out
# end the target with a nonzero status. The engine, mode and depth come from
# the task's own configuration as sby resolved it. The shell outlives a TERM
# sent to the run, so the result line is still written. The recipe takes part
# in the job server of make, so the basecase and induction of a proof share
# the FORMAL_JOBS slots with the other proofs.
$(FORMAL_TARGETS): formal-%:
	+@trap : TERM; name=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	dir=$(BUILD)/formal/$*; log=$(BUILD)/formal/$*.log; mkdir -p $(BUILD)/formal; \
	rm -f $(BUILD)/formal/$*.result; \
	/usr/bin/time -o $(BUILD)/formal/$*.time -f '%e %U %S' \
	  timeout $(FORMAL_TIMEOUT) $(SBY) -j $(FORMAL_JOBS) -f -d $$dir formal/$$name/$$name.sby $$task > $$log 2>&1; rc=$$?; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | tail -1); \
	[ $$rc -ne 124 ] || status=TIMEOUT; \
	[ -n "$$status" ] || status=ERROR; \
	cfg=$$dir/config.sby; \
	engine=$$(sed -n '/^\[engines\]/,/^\[/{/^[a-z]/p}' $$cfg 2>/dev/null | head -1 | tr ' ' '-'); \
	mode=$$(sed -n 's/^mode *//p' $$cfg 2>/dev/null); \
	depth=$$(sed -n 's/^depth *//p' $$cfg 2>/dev/null); depth=$${depth:-20}; \
	case "$$mode:$$engine" in \
	  prove:abc-pdr) kind=pdr; reach=unbounded ;; \
	  prove:*)       kind=k-induction-$$depth; reach=unbounded ;; \
	  bmc:*)         kind=bmc; reach=$$depth ;; \
	  cover:*)       kind=cover; reach=$$depth ;; \
	  *)             kind=-; reach=-; status=ERROR ;; \
	esac; \
	[ "$$status" = PASS ] || reach=-; \
	set -- $$(tail -1 $(BUILD)/formal/$*.time 2>/dev/null) 0 0 0; \
	cpu=$$(awk "BEGIN {printf \"%d\", $$2 + $$3}"); wall=$$(awk "BEGIN {printf \"%d\", $$1}"); \
	printf $(FORMAL_ROW) $* $${engine:--} $$kind $$reach $$status $$cpu $$wall \
	  > $(BUILD)/formal/$*.result; \
	echo "formal: $* $$status, $$cpu s CPU, $$wall s wall"; \
	[ $$rc -eq 0 ] && [ "$$status" = PASS ]
