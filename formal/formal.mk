# =============================================================================
# formal.mk : SymbiYosys proofs of the block's obligations
# =============================================================================

FORMAL_MK     := $(lastword $(MAKEFILE_LIST))
BUILD         ?= build
SBY           ?= sby
FORMAL_JOBS   ?= $(shell nproc)

# An entry names task <task> of formal/<folder>/<folder>.sby as <folder>.<task>
FORMAL_PROOFS := seg_refs.bmc \
                 sched_wait.sites2 \
                 sched_wait.steady2 \
                 sched_wait.steady3 \
                 sched_wait.steady4 \
                 sched_wait.borrow2 \
                 tc_lru.prove \
                 tc_preempt.bmc \
                 tc_owner.prove \
                 tc_exclusive.bmc \
                 tc_exclusive.cover

FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_PROOFS))

.PHONY: formal formal-all $(FORMAL_TARGETS)

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.status
	@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) -f $(FORMAL_MK) BUILD=$(BUILD) formal-all; \
	pass=$$(cat $(BUILD)/formal/*.status 2>/dev/null | grep -c '^PASS'); \
	total=$(words $(FORMAL_PROOFS)); \
	echo "formal: $$pass of $$total proofs passed"; \
	[ $$pass -eq $$total ]

formal-all: $(FORMAL_TARGETS)

# Every listed task of one cache proof folder
.PHONY: formal-tc_lru formal-tc_preempt formal-tc_owner formal-tc_exclusive
formal-tc_lru: formal-tc_lru.prove
formal-tc_preempt: formal-tc_preempt.bmc
formal-tc_owner: formal-tc_owner.prove
formal-tc_exclusive: formal-tc_exclusive.bmc formal-tc_exclusive.cover

# A proof passes only when sby reports PASS. FAIL, ERROR, UNKNOWN and a
# timeout all end the target with a nonzero status.
$(FORMAL_TARGETS): formal-%:
	@name=$(word 1,$(subst ., ,$*)); task=$(word 2,$(subst ., ,$*)); \
	dir=$(BUILD)/formal/$$name.$$task; mkdir -p $(BUILD)/formal; \
	$(SBY) -f -d $$dir formal/$$name/$$name.sby $$task > $(BUILD)/formal/$*.log 2>&1; rc=$$?; \
	status=$$(grep -o 'DONE ([A-Z]*' $(BUILD)/formal/$*.log | tail -1 | sed 's/DONE (//'); \
	[ -n "$$status" ] || status=ERROR; \
	echo "$$status" > $(BUILD)/formal/$*.status; \
	secs=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $(BUILD)/formal/$*.log | tail -1); \
	echo "formal: $* $$status in $${secs:-?} s"; \
	[ $$rc -eq 0 ] && [ "$$status" = PASS ]
