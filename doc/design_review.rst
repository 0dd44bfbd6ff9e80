=======================================
Sawyer-UWB Design Review Record
=======================================

1. Scope
========

The architecture plan was reviewed before design work by reviewers who had no
part in it and were given only the requirements and the plan. Each finding is a
concrete failing case worked through the plan. The plan was fixed before RTL
was written, and the fixes are part of the specification. A second review of
the fixed plan added the cases of section 3. Section 4 lists faults found
later by proofs and tests, section 5 the review of the change to the
template path, section 6 a reading of the RTL of every unit outside the
scheduler, the queues and the cache, sections 7 and 8 the later reviews, and
section 9 the findings of the top-level runs.

2. First Review
===============

The findings of the first review are listed in the following table. The last
column names the test or run that covers the case, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 4-pulse exhaustive real-time job was admitted although its switch
       cycles pushed it past Q, and its last pulse was abandoned. A job admitted
       in coarse-then-fine mode kept real-time rank after the context was
       switched to exhaustive.
     - high
     - Admission requires 32 + N x W_pulse <= Q. Mode and limits are latched at
       acceptance. A real-time job is demoted after Q cycles of occupancy.
     - ``make test-unit-ctx`` (admission at N and N + 1, mode change after
       acceptance), ``make test-top-default-one_port`` (an admitted and a
       refused real-time job) and ``make test-top-default-rt_admit`` (N at
       the limit and N + 1 in both modes, mode and limits changed after
       acceptance).
   * - R2
     - The 64-cycle slack assumed a single lag-group wait. A waiting real-time
       job could wait for a background boundary and then for another job's
       capped boundary, and the drain had no stage count.
     - high
     - The running real-time job is abandoned at whatever cycle keeps the
       waiting job's first MAC within Q of ready. The drain is limited to 64
       cycles with a stage count in the specification.
     - ``make test-unit-sched`` (first MAC within Q). Drain measured by
       ``make test-unit-xnorm`` (40 cycles to the result, 44 to the records).
       ``make test-top-default-isolation`` and ``make test-top-default-rt_sites``
       (latency of every real-time job against its bound). The isolation test
       has not been run in the W = 128 build.
   * - R3
     - The isolation test measured the flooding site's own real-time jobs,
       which the borrowing limit holds back, so it could never pass.
     - high
     - The isolation test floods the fourth port and measures real-time jobs
       of the three backlogged sites within their borrowing limit.
     - ``make test-top-default-isolation`` (120 real-time jobs on three
       backlogged sites with the fourth port flooding).
   * - R4
     - The backlogged-site wait bound counted Q of borrowing per site, but a
       site could borrow past -Q with a job admitted just above it.
     - high
     - The bound counts 2Q and one pulse per borrowing site, and demotion after
       Q cycles caps the debt.
     - Wait-bound assertion in saw_sched, run by ``make test-unit-sched``.
       ``make formal-sched_wait.sites2`` and ``steady2`` to ``steady4`` prove
       the bound without borrowing by induction, and
       ``make formal-sched_wait.borrow2`` proves it with borrowing to a depth
       of 80 cycles in a reduced build.
   * - R5
     - Under Selfish-LRU an idle real-time context's template was evicted
       first, and its first pulses missed on 15 phases.
     - high
     - The cache touches every line of a real-time job's template at
       acceptance.
     - ``make test-unit-tc`` (touch sequence) and
       ``make test-top-default-rt_evict`` (another site's swap evicts the
       template before acceptance, the latency bound holds).
   * - R6
     - With weights 16, 16, 16 and 1 the weight-1 site got 2.2 % less than its
       share because turns end at pulse boundaries.
     - medium
     - Credit per visit is 8 x WEIGHT, and the 2 % target is stated for weights
       summing to at most 256 with every share at least 8/256.
     - ``make test-unit-sched`` (equal and skewed weights over 10^6 cycles),
       ``make test-top-default-fair3_skewed`` and ``fair4_skewed`` at the top
       over 250,000 cycles, and the 10^6-cycle runs
       ``make -f dv/top/top.mk default/fair3_skewed_long`` and
       ``default/fair4_skewed_long`` outside CI.
   * - R7
     - Contexts of two sites merged on one miss register that kept only the
       last requester. A reset of that site dropped the fill and stalled the
       other site's read.
     - high
     - Each miss register keeps a requester bit. Lines are now private to
       their context and a miss merges only with a miss of the same context,
       so two contexts never share a register.
     - ``make test-unit-tc`` (merge within a context only, contexts
       invalidated in mid-fill with OKAY, SLVERR and DECERR).
   * - R8
     - A template swap probe ran while a fill of the old template was in
       flight, and the stale fill was installed afterwards.
     - high
     - Misses in flight for the old template are marked to be dropped before
       the probe, and SWAP_PENDING clears only after it.
     - ``make test-unit-tc`` (swap with a fill outstanding) and
       ``make test-top-default-swap_job`` (swap during a touch with fills in
       flight, old buffer rewritten, swap back).
   * - R9
     - The fine pass cannot start until the coarse peak leaves the normalizer,
       so a coarse-then-fine pulse could not take 160 cycles.
     - medium
     - A fixed turnaround T_CF of at most 16 cycles is part of the pulse work
       and of admission.
     - T_CF measured by ``make test-unit-xcor`` and ``make test-unit-xnorm``.
   * - R10
     - The next pulse's phase 0 was prefetched from the old template base and
       later phases from the new one, so the result mixed two templates.
     - high
     - A pulse latches base and generation at its first reference fetch,
       including a prefetch. This fix was replaced by the latch at dispatch
       of row W5.
     - ``make test-unit-xcor`` (a pulse addresses the base it was dispatched
       with), ``make test-top-default-swap_prefetch`` and
       ``swap_rt_prefetch`` (writes swept across the prefetch of the next
       pulse, each result against the template of the generation it
       reports).
   * - R11
     - A preempting context that hit a shared line took its ownership, and the
       preempted context then missed once more than the bound on lines brought
       in allowed.
     - medium
     - The bound counts distinct lines accessed by the preempting context, hits
       included.
     - ``make test-unit-tc`` (preemption traces in which the preempting
       context reads the preempted context's addresses and hits its own
       older line) and ``make formal-tc_preempt`` (see row P2).

3. Second Review
================

The cases of the second review are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A real-time touch and a later fetch merged into a miss that a template
       swap had marked to be dropped. The fill was discarded and the fetch
       never answered, so the shared correlator stalled.
     - high
     - A request never merges into a drop-marked miss, and a dropped fill is
       reissued for every requester bit still set.
     - ``make test-unit-tc`` (swap with a fill outstanding and a live
       requester).
   * - S2
     - A touch sequence of the old template continued after the swap purge and
       reinstalled stale lines, which a later pulse hit.
     - high
     - A touch sequence counts as a user of its base. A swap cancels it, the
       purge waits for it to stop, and it restarts on the new base.
     - ``make test-unit-tc`` (touch then swap).
   * - S3
     - With three sites holding real-time jobs, the Q limit of the third forced
       the second to be abandoned although it had been admitted.
     - high
     - A waiting job's Q limit restarts whenever a real-time job ahead of it
       finishes, which gives Q with one other real-time site and k x Q with k.
     - ``make test-unit-sched`` and ``make test-top-default-rt_sites`` (two,
       three and four sites with real-time work).
   * - S4
     - Windows that arrived after the active job held its count but before the
       pending job became active had no claimant and were freed silently.
     - medium
     - The pending job claims as soon as the active job holds its full count,
       and FIFO entries carry their job.
     - ``make test-unit-ctx`` (pending job claiming).
   * - S5
     - Another site's misses blocked a real-time job's hits, because beats were
       returned in request order across all requesters.
     - high
     - Order is kept within a request stream only, and touches that find no
       free miss register wait outside the lookup pipeline.
     - ``make test-unit-tc`` (hit on one stream passing a miss on another) and
       ``make test-top-default-cold_neighbour`` (four miss registers busy for
       another site). The slower variants are rows P13 and P14.
   * - S6
     - A timeout on one site invalidated template lines that another site was
       using, because ownership had moved to the aborting context.
     - high
     - The owning context is part of the cache tag, so no two contexts share
       a line.
     - ``make test-unit-tc`` (copies of one template in every site,
       invalidate one site).

4. Findings of Proofs and Tests
===============================

Later work found the faults of the plan in the following table. Each one is a
failing case from a proof or a test.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Weights 4 and 4 with 32-cycle pulses. Site 0 was credited again at
       turn changes that found site 1 idle and built up a deficit of 89, so
       when site 1 became backlogged it waited 90 cycles against a bound of
       64.
     - medium
     - A site whose deficit is still positive at a visit is set to exactly one
       credit. The same fault raised the deficit assertion in every accuracy
       part of the two-port build.
     - ``make formal-sched_wait.sites2`` (induction, passes),
       ``make test-unit-sched`` (a site alone, then backlogged) and
       ``make test-top-mid-accuracy1`` to ``8``.
   * - P2
     - A full set in which the preempting context owned one line before the
       preemption. Its one access evicted the preempted context's oldest
       line, whose reload then evicted the preempting context's older line,
       which the preempted context used next, giving two extra misses against
       a bound of one.
     - low
     - Lines are private to their context (row C1), so the preempted context
       never relies on a line another context owns, and the bound of the
       Sawyer-UWB Interface Specification, section 9.2, holds for every line.
     - ``make formal-tc_preempt`` (any start state, lines of other
       contexts at the same address included), ``make test-unit-tc``
       (preemption trace in which the preempting context hits its own older
       line, and the bound checked per set on random preemption traces) and
       ``make test-top-default-cache_preempt`` (a real-time job preempts a
       background job on the same template, misses of the preempted context
       per set within the bound).
   * - P3
     - Two sites with admitted real-time jobs whose windows arrive 3,000
       cycles apart. The real-time turn was held across the window gaps and
       occupancy counted elapsed time, so both jobs were demoted with
       RT_OVERRUN.
     - high
     - A real-time job holds the turn only while it has a ready pulse, and
       occupancy counts only the cycles its pulses occupy the correlator.
     - ``make test-top-default-four_ports`` and ``make test-unit-sched``.
   * - P4
     - A site was clamped to zero while idle but kept its credit flag, so it
       dispatched later with no credit and the other site waited past the
       bound at step 122.
     - medium
     - The credit flag is cleared in the cycle the deficit is clamped.
     - ``make formal-sched_wait.sites2``.
   * - P5
     - With one context per site the round-robin pointer could name a context
       of another site.
     - low
     - The pointer is taken modulo the contexts of a site. No shipped build
       has one context per site.
     - ``make formal-sched_wait.steady4``.
   * - P6
     - The borrowing test ignored background work already dispatched, and a
       demoted job could leave its next-slot pulse behind, so the debt passed
       2Q plus one pulse.
     - medium
     - A real-time job starts only while its deficit less the dispatched but
       uncharged work is above -Q, and dispatches another pulse only while
       its occupancy and the nominal work in flight stay under Q.
     - ``make formal-sched_wait.borrow2`` (depth 80).
   * - P7
     - A real-time job that ended in the cycle of its pick kept the real-time
       turn, and its debt grew without limit.
     - high
     - The real-time turn requires the context to hold a real-time job.
     - ``make formal-sched_wait.borrow2`` (depth 80).
   * - P8
     - Background pulses stalled on template fills are charged their stall
       cycles, so a site's debt passed 2Q plus one pulse in the four-port
       test.
     - low
     - The debt limit of the Sawyer-UWB Interface Specification, section
       8.4, is stated at nominal pulse work. Stall and recompute cycles
       deepen the debt and are charged to the site that caused them.
     - ``make test-top-default-four_ports``. Listed in the README.
   * - P9
     - Site resets were sequenced in saw_regs and site errors in saw_ctx. A
       site error set the reset flag of the job table, which cleared
       CTX_OVERRUN and left HALTED on its own.
     - medium
     - saw_fault is the single sequencer of every site and carries a keep
       flag for site errors.
     - ``make test-unit-fault``, ``make test-unit-ctx``, ``make test-top-
       default-site_desc_error`` and ``site_cpl_error``.
   * - P10
     - Job records of TIMEOUT and POISONED aborts took their job flag from a
       holding register that was not reset, so DONE_CYCLE could read 0.
     - medium
     - The flag is set for every abort record.
     - ``make test-top-default-site_abort`` (record fields).
   * - P11
     - A descriptor fetch or completion write error cleared the capture
       counters and restarted the window sequence number of the site.
     - medium
     - saw_cap clears its counters and sequence number only on a site reset,
       not on a site-error abort.
     - ``make test-unit-cap`` and ``make test-top-default-site_desc_error``
       and ``site_cpl_error``.
   * - P12
     - A job abort or site reset freed the next correlator slot in the middle
       of a pulse. A pulse of another site with an uncached template took the
       slot, and its fills delayed the running pulse, which was itself
       waiting on fills, by 62 to 70 cycles, so other sites lost more than
       one lag group.
     - high
     - Each pulse slot has its own return order in saw_tc and its own routing
       queue in saw_frac (row C2). A prefetch holds at most two miss
       registers and takes one only while the running slot waits for no
       fill. Reads that found no register start their fills as soon as
       registers free, not one fill at a time behind the in-order replay,
       which had made a cold pulse take about 990 cycles.
     - ``make test-unit-tc`` (prefetch holding its share while the running
       slot hits and misses, and reads without a register fetched
       together). ``make test-top-default-site_capture``,
       ``make test-top-default-site_abort`` and ``site_abort_rt`` pass, with
       no observed record later than without the fault by more than one lag
       group, once a cold context is touched before it runs (section 7), and
       so does ``make test-top-default-bad_device``.
       ``make test-top-default-site_capture`` starts its streams once every
       template is warm, because the order in which the touches share the
       miss registers follows the host's register timing.
   * - P13
     - A real-time job with a resident template became ready while another
       site's background pulse waited on 400-cycle template fills. The
       stalled pulse reached no lag-group boundary, so the real-time job
       waited for the whole pulse (7,373 cycles against 3,648).
     - high
     - A background pulse that has held a waiting real-time job for 32 cycles
       without reaching a boundary is abandoned and replayed, and its cycles
       stay charged to its own site.
     - ``make test-top-default-cold_single_slow`` (1,877 cycles) and
       ``make test-unit-sched`` (first MAC 52 cycles after ready behind a
       600-cycle stall).
   * - P14
     - With 1,500-cycle fills on other sites, the second pulse of a resident
       real-time job was switched into a slot whose read stream still held
       the template misses of the pulse abandoned there. It waited about
       2,500 cycles without a MAC, these cycles counted as its occupancy, and
       the job was demoted with RT_OVERRUN.
     - high
     - Every template read carries its pulse slot and the slot's epoch. A
       released slot flips its epoch and cancels its reads in saw_tc, which
       empties the slot's order queue, and saw_frac drops beats of an old
       epoch (row C3).
     - ``make test-top-default-cold_neighbour_slow`` (passes, the real-time
       job takes 1,628 cycles against its bound of 3,648 while a refill of
       the neighbour it displaced is on the bus) and
       ``make test-unit-tc`` (cancel with a fill on the bus).

5. Review of the Template-Path Change
=====================================

The change to context-private lines, precedence of the running pulse and
cancel on abandon was reviewed against the requirements and the
specification. The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - Private copies of one template at one address all mapped to the same
       sets, so sixteen contexts on one template needed sixteen ways of 64
       sets and every read missed.
     - high
     - The set index is skewed by the context, set(A, c) = A[6:0] XOR
       (bitrev(c) << (7 - CTX_W)), so the copies spread over all 128 sets.
     - ``make test-unit-tc`` (copies of one template in the sets the formula
       gives, twelve contexts on two templates with victims and LRU order per
       set, two contexts of one site each missing once and then hitting its
       own copy), ``make test-top-default-throughput_shared`` (warm-cache
       utilization with the four contexts of every site on one template) and
       ``make test-top-default-isolation_shared`` (real-time and background
       contexts of a site on one template).
   * - C2
     - The next slot's pulse shared the running pulse's in-order read stream.
       Its misses took all four miss registers, and the running pulse's hits
       returned behind them, about one fill latency late.
     - high
     - Each pulse slot has its own return order in saw_tc and its own routing
       queue in saw_frac, and a pulse keeps its slot from dispatch to its end.
       A prefetch miss takes a miss register only while the running slot
       holds none and has no read queued, and prefetches hold at most two
       registers. The switch target's reads are prefetches under the same
       rule, and reads left without a register take one as soon as it frees.
     - ``make test-unit-tc`` (prefetch holding its share while the running
       slot hits and misses, across a change of the running slot, and reads
       without a register fetched together).
       ``make test-top-default-site_capture`` and ``site_abort`` (both
       pass).
   * - C3
     - A cancel without a shared identity: a beat already in the cache's
       output stage after saw_frac dropped its read was taken as the running
       pulse's next beat, or a dropped read stayed unanswered and stopped
       the correlator.
     - high
     - Reads and responses carry slot and epoch. saw_tc withdraws every read
       of a cancelled slot before its decision stage and answers the others
       under their old epoch, and saw_frac drops beats whose epoch is not
       live. Assertions in both units check that every taken beat answers a
       live read and that a withdrawn read is answered at most once, under
       its own tag, in the cycle after the cancel.
     - ``make test-unit-tc`` (cancel in the decision stage, in the data
       stage, in the cycle the fill completes, and random reads with
       cancels), ``make test-unit-xcor`` and ``make test-unit-xnorm``.
   * - C4
     - A rewind that cancelled the miss threw away a fill already on the bus,
       so the replay missed again, and with slow fills the phase never
       landed.
     - medium
     - A cancel withdraws reads only. The fill is installed for its context,
       and fills are discarded only on a job abort, a site reset or a swap
       drop mark.
     - ``make test-unit-tc`` (cancel with a fill on the bus, then the
       replay hits) and ``make test-top-default-cold_neighbour_slow``
       (passes).
   * - C5
     - A template swap of one context purged its sibling's private copy of
       the same template.
     - medium
     - A swap marks and probes only the swapping context's misses and lines.
     - ``make test-unit-tc`` (swap of one context with a sibling and another
       site on the template and a sibling fill in flight, the sibling then
       hits every line) and ``make test-top-default-cache_swap_sibling`` (no
       fill of the sibling's copy after the swap, its job in 569 cycles).

6. Review of the RTL
====================

The RTL of saw_cap, saw_seg, saw_frac, saw_xcor, saw_norm, saw_ctx, saw_stat,
saw_regs, saw_fault, the packages and saw_top was read in full. The
findings are listed in the following table, and the last
column names the test or proof that covers each fix.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Results entered the 8-entry record queue of saw_ctx without a
       reservation, so a completion write channel stalled for some thousand
       cycles let the queue overwrite records of every site.
     - high
     - Each dispatched pulse reserves its records in a 12-entry queue, and
       saw_ctx holds off dispatch while the queue lacks room for the next
       pulse. The specification, section 7, states that a stalled write
       channel pauses dispatch and never loses a record.
     - ``make test-unit-ctx`` (record_stall, the drain held 10,000 cycles
       under full load) and ``make test-top-default-cpl_stall``.
   * - V2
     - A capture port accepted a beat in the first cycle of a site reset,
       while IN_RESET already read 1.
     - medium
     - TREADY is gated by the site reset in the same cycle, and the path is
       listed with its budget.
     - ``make test-unit-cap`` (TREADY against the reset of every cycle).
   * - V3
     - A second preemption that finds the suspended slot taken was handled
       by logic that no check showed to be unreachable.
     - medium
     - The assertion ``a_no_displace`` (no preemption while the suspended
       slot is held) and a proof over saw_xcor_seq with free inputs show the
       case unreachable. The displacement path, its abandon report and the
       rewind of saw_ctx that it fed were removed from the RTL (section 8).
     - ``make formal-xcor_slot.default`` (and ``.small``, ``.large``),
       ``make test-unit-xcor``.
   * - V4
     - The normalizer's check that a reused slot reads its own reference
       energy relied on a flag that was never cleared per pulse, so it could
       not fail.
     - medium
     - The presence flag is kept per slot entry and cleared by the begin
       token, and ``a_energy_latency`` checks the energy stage's latency.
     - ``make test-unit-norm`` and its small, mid and large builds, whose
       reference-order case sends the beats late, scattered, across a
       suspension and ahead of the previous pulse's last token in the slot,
       with the assertions on.
   * - V5
     - Job fields of saw_ctx_context that reach other units under a valid
       mask had no reset, and two intake flags were reset from an input.
     - low
     - The fields are cleared in reset and the flags reset to 0.
     - ``make test-unit-ctx``.
   * - V6
     - CAP_COMMITTED counted a header taken during a site-error abort,
       whose window the window buffer then frees.
     - low
     - Such a header is not counted and returns its sequence number.
     - ``make test-unit-cap`` (abort started while a header is offered).
   * - V7
     - The round-robin arbiter searched its requesters serially, a 32-deep
       chain in the large build.
     - low
     - A masked and an unmasked priority encoder, proven to grant as
       before.
     - ``make formal-rr_arb.n32`` (and ``.n4``, ``.n16``).
   * - V8
     - The correlator kept a reference-error register pair that only
       assertions read.
     - low
     - Removed. Fill errors poison the job through the cache.
     - ``make test-unit-xcor`` (the error names the slot of the request).
   * - V9
     - The normalizer's per-slot tables were sized for four slots, one more
       than the correlator has, and saw_seg sized its reserve sums for at
       most eight sites without a check. The history and staging depths of
       saw_cap had margins of four entries with no stated derivation.
     - low
     - The normalizer's tables are sized by XCOR_SLOTS, the correlator's
       slot count, with an elaboration check on the width of the slot number
       and the assertion ``a_slots_in_range`` (section 8). saw_seg stops
       elaboration for a build with more sites than its sums hold. The
       capture depths are unchanged, and their bounds are derived in the
       microarchitecture document, section 3.1.1.
     - ``make test-unit-norm``, ``make test-unit-xnorm`` and their small,
       mid and large builds, ``make lint`` (the saw_seg check fires on a
       16-site build list), ``make test-unit-seg``, ``make test-unit-cap``
       and its small and mid builds (the drain_rule cases reach every
       derived bound).

7. Review of the Warm-Before-Run Change
=======================================

Two containment runs still failed when the block was otherwise complete. A
job abort or a site reset left its context's template cold, the next pulse of
that context stalled about 17 cycles per phase on the shared correlator, and
records of other sites came up to 254 cycles late, a real-time job of another
site 930 cycles late, against one lag group. The change fetches a cold
context's template by a touch before any of its pulses may run (interface
specification, section 9.5). It was reviewed against the requirements and the
specification, and the findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A job timed out and its context started a touch of base T0. Software
       then wrote TMPL_BASE = T1, and with no user of T0 the purge ran at
       once. The touch went on installing T0 lines after the purge and marked
       the context warm while T1 was absent, so after the T0 buffer was
       reused and swapped back, stale lines hit with no error.
     - high
     - A touch latches its base and generation and counts as a user of the
       base. A TMPL_BASE write cancels the context's touch, with its walk
       stopped, its fills marked to be dropped and its dropped reads not
       issued again, and warm is set only on a full touch of the current
       generation.
     - ``make test-unit-tc`` (a swap in the middle of a touch ends it
       without ``full``, and nothing of the old base is looked up, installed
       or fetched twice afterwards), ``make test-unit-ctx`` (a full touch of a
       stale generation leaves the context cold and a new touch follows) and
       ``make test-top-default-warm_swap_touch`` (the write cuts the touch
       after 8 of its 64 lines, no line of the old base is read from the
       write on, and after the old buffer is rewritten and swapped back each
       of its lines is filled once and every record matches the model).
   * - W2
     - Every context was cold at once with short watchdogs. 1,024 touch
       fills through two miss registers outlasted the watchdog, every
       timeout threw the touched lines away, and no context ever ran.
     - high
     - The watchdog does not count while the context is cold, a watchdog
       expiry keeps the context's lines, and with the correlator empty
       touches may take all four miss registers.
     - ``make test-top-default-warm_all_cold`` (every context cold at once,
       from power-up and after a reset of every site, with a watchdog of 9
       units, which covers one pulse of every context with its switch and
       the drain. The last context is ready 16,068 and 16,055 cycles after
       the activations, so a watchdog that counted cold cycles would have
       expired, and every job completes), ``make test-unit-ctx``
       (the watchdog counts warm cycles only, expiry cycle exact, and an
       expiry keeps the lines) and ``make test-unit-tc`` (touches take four
       registers with the correlator idle).
   * - W3
     - An idle real-time context stayed warm after another site's touches
       evicted its lines. Its next real-time job was ready at window commit
       and stalled about 272 cycles, beyond the latency bound behind one
       other real-time site.
     - high
     - A touch is issued at every real-time acceptance, cold or warm, and a
       real-time job is ready only when that touch has been answered and its
       first window has committed.
     - ``make test-top-default-warm_rt_idle`` (latencies of 2,105, 3,127
       and 571 cycles against 3,648 and 2,624) and ``make test-unit-ctx`` (a
       real-time acceptance on a warm context issues a touch and holds the
       job until it is answered).
   * - W4
     - A site reset made four contexts cold. Their touches held the miss
       registers for thousands of cycles, so another site's cold context
       waited behind them and a running pulse that missed found only two
       registers.
     - medium
     - Touches are walked one context per site and taken one line at a time,
       round robin over sites, behind the correlator's reads. While a pulse
       runs, touches and prefetches together hold at most two miss registers
       and touches at most one. The specification states the touch time and
       the slowdown from other sites.
     - ``make test-unit-tc`` (touches of two sites interleaved beside a
       running pulse that misses, fill bursts counted on the bus against both
       limits) and ``make test-top-default-warm_site_reset`` (the cold
       context of another site is ready 5,533 cycles after its job was
       issued, against the 19,456 of the specification's touch bound, while
       site 1 fills 62 of its lines during that touch and 194 after it).
   * - W5
     - A pulse dispatched to the next slot latched its base only at its
       first fetch, so a swap in between made it run on a base its context
       was never warmed for, and the rule that restarted a real-time
       prefetch on the new base restarted a pulse of a context now cold.
     - medium
     - A pulse latches its base and generation at dispatch from the base its
       context is warm on, and the restart rule is removed. Pulses dispatched
       before a swap finish on the old base as its users.
     - ``make test-top-default-warm_swap_dispatch`` (swaps around dispatch,
       background and real-time. Each record matches the model for the
       template of the generation it reports, the 38 records of the new
       generation come at least 702 cycles after the last fill of its touch,
       and the 26 of the old generation at most 1,075 cycles after the
       write against 1,184),
       ``make test-unit-xcor`` (a pulse addresses the base it was dispatched
       with while the context's base differs) and the assertion
       ``a_no_pick_while_swap`` of saw_top.

The touch of a poisoned template is checked by
``make test-top-default-touch_poison``. The touch reads 44 of the 64 lines,
the bad one included, and none twice, and the job ends POISONED with no pulse
record and no pulse counted, while the busy site loses 66 cycles (256
allowed). A pulse of the job would have fetched the bad line again. The run of
a bad device
(``make test-top-default-bad_device``), in which every job of one site ends by
its watchdog or a poisoned touch while the other sites are backlogged and one
of them runs real-time jobs, first failed after the change. Records of the
backlogged sites drifted by up to 6,551 cycles against the run without the
fault, because the abandon of a context with nothing in the correlator held
the pulse switch for one cycle, and a later preemption then fell on another
lag-group boundary and turned deficit round robin onto another site. The
switch now waits for no abandon. It passes over the slots an abandon drops
and takes the next live pulse in the same cycle, with cases in
``make test-unit-xcor`` for an abandon of an idle context, of the running
pulse in its last MAC cycle, and of an occupied next slot and a suspended slot
in the last MAC cycle of another site's pulse, and every record of the
backlogged sites then lands at most one lag group (8 cycles) after its
fault-free cycle. In the last run the 202 real-time jobs took at most 77
cycles over their own work and the shares of the three backlogged sites were
within 0.41 % of their weights over 250,000 cycles
(``make test-top-default-bad_device``), and within 0.21 % over 10^6 cycles in
``make test-top-default-bad_device_long``. The bad site captures nothing, so
none of its jobs runs a pulse. The aborts of a pulse in the correlator are
run separately (section 8).

A later proof of the wait bound with ready flags that drop alone found one
more fault of the change's specification. On the two-site scheduler build,
the registered pick of another site's context went stale when that context
turned cold in its load cycle (a TMPL_BASE write), nothing loaded in that
cycle, and the waiting site started after 73 cycles against a T_wait of 72.
The bound had no cycle of slack. The specification, section 8.4, now adds
one cycle to T_wait for every ready flag that drops alone during the wait,
which ``make formal-sched_wait.sites2_drops`` proves on that build and
``make test-unit-sched`` checks in the default build with lone drops in
mid-turn and during a real-time turn.

8. Review of the Landed RTL
===========================

The scheduler, the correlator sequencer and the normalizer were read again
after the warm-before-run change, the withdraw of a next-slot pulse and the
visit rule had landed, together with the list of known issues. The findings,
and those of the runs added for them, are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A next-slot pulse that is the last of its job is withdrawn while its
       context's offer already names the next job, in the other mode.
       saw_sched refunded the work of the offer's mode, so the site's
       pending work and projected deficit stayed off by W_EXH - W_CF until
       the site drained. saw_ctx keeps the active job in its offer until
       that job ends, so the assembled block did not reach the case.
     - low
     - saw_xcor_seq reports the mode of the released slot with the withdraw,
       and saw_sched refunds the work of that mode.
     - ``make test-unit-sched`` (an exhaustive pulse withdrawn ahead of a
       coarse-then-fine job and the reverse, pending work and deficit checked
       every cycle against the bench's ledger; both fail on the old RTL),
       ``make test-unit-xcor`` (the reported mode on every withdraw).
   * - L2
     - A withdraw reported in a cycle that also loaded a pulse was not
       refunded from the work that the wait-bound check counts for other
       waiting sites, which stayed one pulse high (1,536 against 1,024).
     - low
     - The load and the refund are applied in the same cycle.
     - ``make test-unit-sched`` (withdraw and load in one cycle; fails on the
       old RTL).
   * - L3
     - The wait bound of the specification, section 8.4, was stated only for
       weights that give every site a credit of at least W_EXH. With a
       lighter site a waiting site can wait one more pulse, and no proof
       reached that visit.
     - medium
     - T_wait now holds for every weight (specification, section 8.4). Its
       factor V_s counts the visits that a light waiting site needs to clear
       the debt of its last pulse, during which every other site runs a
       credit, and its term X_t allows one more pulse to a site that the turn
       reaches past a light site. With weights 8, 40, 80 and 128 the bench
       saw site 0 wait 15,872 cycles, against 3,520 by the former formula
       and 18,944 by the new one. No RTL changed.
     - ``make formal-sched_wait.sites2_weights`` (two sites, weights 0 to
       3), ``sites2_light`` and ``sites3_light`` (weights 0 and 1), each
       unbounded by k-induction in ``make formal-slow``,
       ``make formal-sched_wait.sites2_full_bmc`` (weights 0 to 255, bounded
       to 100 cycles, because the unbounded proof over that range failed
       twice; listed in the README), ``make test-unit-sched`` (every weight;
       larger weights and four sites are checked only there and by the
       model's self-test).
   * - L4
     - The displacement path of saw_xcor_seq (a preemption while the
       suspended slot is held), proved unreachable, was still built, with an
       abandon report into the rewind of saw_ctx that served only it and an
       excluded cover bin.
     - low
     - The path, its report and that use of the rewind are removed. The
       assertion ``a_no_displace`` now states that no preemption starts
       while the suspended slot is held, and the proof holds it.
     - ``make formal-xcor_slot.default`` (and ``.small``, ``.large``),
       ``make test-unit-xcor``, ``make test-unit-ctx``.
   * - L5
     - The normalizer's per-slot tables were sized for four slots, while the
       correlator has three (row V9).
     - low
     - Sized by XCOR_SLOTS, shared with saw_xcor and the cache, with an
       elaboration check.
     - ``make test-unit-norm``, ``make test-unit-xnorm`` and their other
       builds, ``make synth-unit-norm`` (7,427 cells fewer).
   * - L6
     - No top-level run aborted a pulse while it was in the correlator.
     - medium
     - Three runs of the default build abort a pulse that is running (by its
       watchdog, by an errored refill of an evicted line of a warm context)
       or suspended by a real-time pulse of another site (by a poisoned
       refill), each against the same run without the fault (test plan,
       section 4.4).
     - ``make test-top-default-abort_running_watchdog``,
       ``make test-top-default-abort_running_fill_error``,
       ``make test-top-default-abort_suspended_poison``.
   * - L7
     - The refills of an aborted pulse were on the template bus when its
       job's watchdog expired, and they were installed. The specification,
       section 9.3, discarded every fill of an aborted job, while section
       11.2 keeps the lines of a job ended by its watchdog as its valid
       template.
     - low
     - The specification, section 9.3, now installs a fill still on the bus
       at a watchdog expiry and discards only those of a poisoned job, a site
       reset or a swap. The RTL already did so.
     - ``make test-top-default-abort_running_watchdog`` (the evicted lines
       requested before the job record, four of them answered after it, are
       not filled again, and the others are).
   * - L8
     - A poisoned refill of a background pulse suspended by another site's
       real-time pulse dropped its site's only pulse in flight, and the
       site's pending work (640 cycles) was cleared. The site then ran two
       sibling pulses where the run without the fault resumed its pulse and
       ran one more, and a record of another site came 360 cycles late
       against one lag group (specification, section 11.3).
     - medium
     - saw_ctx marks an abandon granted in a job-abort drain as final.
       saw_sched then keeps the site's pending work and charges it one cycle
       at a time while the site has no pulse in flight (specification,
       section 8.2). Charging it at once was tried first and was not enough,
       because the next visit to the site found its deficit below zero and
       added a full credit.
     - ``make test-top-default-abort_suspended_poison`` (other sites at most
       0 cycles later), ``make test-unit-sched`` (two abort cases against the
       ledger; both fail on the old RTL), ``make test-unit-ctx`` (the final
       flag by cause).
   * - L9
     - saw_tc had not been synthesized since its touch walks and the
       precedence of the running pulse's reads, and ``make gate-sched``
       stopped before it simulated, because the scheduler bench reads
       registers that the netlist keeps only as flops.
     - low
     - saw_tc, saw_xcor, saw_ctx, saw_norm and saw_sched were synthesized on
       the current RTL, with no negative slack. The gate-level shell
       rebuilds the registers that the bench and its wait checker read from
       the netlist's flops and compares a hash of them with the RTL's in
       every cycle.
     - ``make synth-unit-<name>`` (implementation document, section 4),
       ``make gate`` (section 7).

9. Findings at the Top Level
============================

The block was run at the top level against the requirements and the
specification, with a real-time-only site, spaced real-time windows, results
that meet a job abort, completion write errors during dispatch, a cold start
of the isolation traffic, the clock period and the paths between units. The
findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Sites 0 to 2 backlogged, site 3 with only real-time jobs of three
       exhaustive pulses 20,000 cycles apart. saw_sched credited a site only
       when the turn came to it and chose turns among sites with background
       work, so site 3 was charged and never visited. From its third job on
       its deficit stayed below -Q, it could not preempt, and its jobs took
       up to 6,082 cycles from ready to record against 3,648.
     - high
     - A site that the turn passes over has no background work ready, and
       its deficit, if negative, gains one credit up to zero
       (specification, section 8.2).
     - ``make test-top-default-rt_lone_site`` (74 cycles over own work at
       worst), ``make test-unit-sched`` (``test_rt_only_site``). Both fail on
       the old RTL.
   * - T2
     - Small build, an admitted real-time job of 31 exhaustive pulses whose
       windows come 84 cycles apart. Each pulse that starts on an idle
       correlator adds up to 16 switch cycles to the occupancy, which
       admission does not allow for, so the job was demoted with
       RT_OVERRUN. The same held for 30 pulses and for coarse-then-fine jobs
       of 41 and 42 pulses.
     - high
     - Real-time occupancy leaves out the switch of every pulse, up to 16
       cycles before its first MAC cycle, which are still charged to the
       site (specification, section 8.3). Admission is unchanged.
     - ``make test-top-small-rt_spaced``, ``make test-top-default-rt_spaced``,
       ``make test-unit-sched`` (``test_rt_switch_each``, idle and loaded).
       The first and the bench case fail on the old RTL.
   * - T3
     - A job of one pulse with WATCHDOG 1 whose last MAC cycle comes about
       20 cycles before the expiry. saw_stat counted every result of
       saw_norm, while saw_ctx dropped the result of the aborting job, so
       the statistics counted a pulse that had no pulse record and was not
       in DONE.
     - medium
     - saw_ctx reports from a register whether it took each result, and
       saw_stat writes its update only for taken results (specification,
       sections 6.3 and 11.2). Site resets and site-error aborts take the
       same path.
     - ``make test-top-default-abort_stats_watchdog``,
       ``make test-top-small-abort_stats_watchdog``,
       ``make test-top-default-abort_stats_site_reset``,
       ``make test-unit-stat`` (``test_dropped``), ``make test-unit-ctx``
       (``abort_results``). All but the site-reset run fail on the old RTL.
   * - T4
     - Small build, four contexts dispatching with pulse records, CQ_SIZE 9,
       one completion write answered SLVERR. saw_q_cpl zeroed the site's
       credit in the cycle after the response, while saw_ctx_intake sees the
       error only when the abort starts, so a dispatch in between reserved
       against a credit of 0 and ``a_reserve_within_credit`` and
       ``a_draw_covered`` fired. No wrong record reached the ports.
     - low
     - The credit of a halted site falls only with its abort, and its
       records are still dropped. ``a_credit_kept`` of saw_q_cpl states the
       rule that the intake relies on.
     - ``make test-top-small-abort_stats_cpl_error``,
       ``make test-top-default-abort_stats_cpl_wrap``,
       ``make test-unit-q`` (halt phase with real intakes). The first and
       the bench phase fail on the old RTL.
   * - T5
     - The constraint set a period of 2,780 ps, while the requirements give
       360 MHz.
     - low
     - The period is 2,777.78 ps. The units listed in the implementation
       document, section 4, were synthesized again at it.
     - ``make synth-unit-<name>``, ``make comb-paths``.
   * - T6
     - Paths through one unit into the logic of another were timed only
       for saw_xcor and saw_frac. Joined, the path from a context's
       ``active_r`` through ``o_pick_valid`` of saw_sched into the room
       flags of saw_ctx_intake took 2,933 ps, 214 ps over the period.
     - medium
     - ``make chain-timing`` times every path of the microarchitecture
       document, section 3.12, across groups of joined netlists. The intake
       forms its reservations and room flags for both outcomes of the pick,
       which only selects among them. Yosys proves the change equivalent.
       Each context keeps the fields that its offer carries in a register
       beside its job slots, so the offer no longer passes through the
       select of the active slot. The pick path keeps 455 ps.
     - ``make chain-group-<group>`` for three of the four groups of
       ``make chain-timing`` (implementation document, section 5.2). The
       group with saw_tc has not run at the corrected period (README, known
       issues).
   * - T7
     - The isolation traffic started while the real-time templates were
       still being touched. The first jobs of a site became ready together
       once warm, ran back to back and took the site's deficit to -Q, so a
       later real-time job of that site could not preempt.
     - high
     - None yet. The run is kept as a listed failure beside the warm run,
       and the warm figures state their condition.
     - ``make test-top-default-isolation_cold``,
       ``make test-top-large-isolation_cold`` (README, known issues).
   * - T8
     - The specification tied capture to CAP_CTRL.ENABLE alone and left
       open the holdoff after a change of the capture registers, a failed
       descriptor read, the abort latency, the drain rate, the reference of
       the share error, the descriptor burst, reads in flight, record order
       across jobs and a disable during a read.
     - low
     - Each is stated in the specification, sections 4.1, 4.2, 7, 8.2 and
       11.3, as the RTL does it.
     - The share check of every fairness run computes the error relative
       to the share. The other rules were stated from the RTL as read, and
       no run was added for them.
