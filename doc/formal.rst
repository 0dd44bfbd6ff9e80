=======================================
Sawyer-UWB Formal Verification
=======================================

1. Proofs
=========

The proof obligations of the block are checked with SymbiYosys on small
builds. Each proof is a harness in ``formal/<proof>/`` that instantiates one
unit, models the units around it, and states the obligation as immediate
assertions, which is the form Yosys accepts through ``read_slang``. The full
concurrent SVA of each unit stays in its RTL and runs in simulation. Every
property and invariant of the window buffer and scheduler harnesses is also
written as concurrent SVA in a checker that is bound to the unit in its unit
testbench (``saw_seg_refs_sva`` and ``saw_sched_wait_sva``), together with the
assumptions of the harness as assertions on the testbench, so ``make
test-unit-seg`` and ``make test-unit-sched`` check them in simulation. The build
is chosen with the ``SAW_NUM_PORTS``, ``SAW_NUM_CTX``, ``SAW_WIN_LEN`` and
``SAW_NUM_PHASES`` macros, and every harness is read with ``SYNTHESIS``
defined, so the RTL assertion blocks are left out.

The proofs are listed in the following table. A bounded proof checks every
trace from its start state up to its depth in cycles. An unbounded proof holds
in every reachable state. The make target of a proof is ``formal-`` followed by
its name.

==========================  =========  ===========================  =====================  ========  ============  =======
Proof                       Unit       Obligation                   Size                   Engine    Kind          Result
==========================  =========  ===========================  =====================  ========  ============  =======
seg_refs.bmc                saw_seg    no free while referenced,    256 segments, 2 sites  abc bmc3  bounded, 7    pass
                                       no leak
seg_refs.prove8             saw_seg    as above                     8 segments, 2 sites    smtbmc    unbounded     pass
                                                                                           yices     k-induction
sched_wait.sites2           saw_sched  backlogged-site wait bound,  2 sites, 32-cycle      smtbmc    unbounded     pass
                                       no flag dropped alone        pulses                 yices     k-induction
sched_wait.sites2_alone     saw_sched  wait bound, flags dropped    as sites2              smtbmc    unbounded     not run
                                       alone                                               yices     k-induction
sched_wait.sites2_drops     saw_sched  wait bound plus one cycle    as sites2              smtbmc    unbounded     pass
                                       per flag dropped alone                              yices     k-induction
sched_wait.sites2_weights   saw_sched  as sites2_drops, every       2 sites, 16-cycle      smtbmc    unbounded     not run
                                       weight from 0 to 3           pulses                 yices     k-induction
sched_wait.sites2_light     saw_sched  as sites2_drops, weights     as sites2              smtbmc    unbounded     pass
                                       0 and 1                                             yices     k-induction
sched_wait.sites3_light     saw_sched  as above                     3 sites, 16-cycle      smtbmc    unbounded     pass
                                                                    pulses                 yices     k-induction
sched_wait.sites2_full_bmc  saw_sched  as sites2_drops, every       as sites2              abc bmc3  bounded, 100  pass
                                       weight from 0 to 255
sched_wait.steady2          saw_sched  wait bound, site backlogged  2 sites, 32-cycle      smtbmc    unbounded     pass
                                       from reset                   pulses                 yices     k-induction
sched_wait.steady3          saw_sched  as above                     3 sites, 16-cycle      smtbmc    unbounded     pass
                                                                    pulses                 yices     k-induction
sched_wait.steady4          saw_sched  as above                     4 sites, 16-cycle      smtbmc    unbounded     pass
                                                                    pulses                 yices     k-induction
sched_wait.borrow2          saw_sched  wait bound and debt limit    2 sites, 8-cycle       abc bmc3  bounded, 80   stopped
                                       with real-time borrowing     pulses, Q of 16
sched_wait.                 saw_sched  as above                     as above               smtbmc    unbounded     not run
borrow2_induct                                                                             yices     k-induction
sched_wait.borrow2_cover    saw_sched  hold count restarted by a    as borrow2             smtbmc    cover, 40     pass
                                       group end behind a waiting                          yices
                                       real-time job
tc_lru.prove                saw_tc     LRU equivalence without      1 set, 8 ways,         smtbmc    unbounded     pass
                                       preemption                   1 context, 16 lines    yices     k-induction
tc_preempt.lemma to         saw_tc     extra misses after a         1 set, 8 ways,         smtbmc    unbounded     pass
tc_preempt.back7                       preemption, from any         4 contexts, 16 lines   bitwuzla  k-induction
                                       preemption point             each
tc_preempt.prove4           saw_tc     as above                     1 set, 4 ways,         smtbmc    unbounded     pass
                                                                    4 contexts, 16 lines   bitwuzla  k-induction
                                                                    each
tc_owner.prove              saw_tc     exclusive ownership,         2 sets, 8 ways,        abc pdr   unbounded     pass
                                       replacement state            4 contexts, 8 lines
                                                                    each
tc_exclusive.bmc            saw_tc     exclusive ownership, whole   32 sets, 8 ways,       abc bmc3  bounded, 16   pass
                                       cache                        4 contexts, 4 MSHRs
tc_exclusive.cover          saw_tc     reachability of the          as above               smtbmc    cover, 16     pass
                                       ownership cases                                     yices
tc_exclusive_small.prove    saw_tc     exclusive ownership, whole   4 sets, 4 ways,        smtbmc    unbounded     pass
                                       cache, reduced               2-bit tags,            bitwuzla  k-induction
                                                                    4 contexts, 4 MSHRs
tc_exclusive_small.prove8   saw_tc     as above                     8 sets, 8 ways,        smtbmc    unbounded     pass
                                                                    2-bit tags,            bitwuzla  k-induction
                                                                    4 contexts, 4 MSHRs
tc_exclusive_small.cover    saw_tc     reachability of the          as above               smtbmc    cover, 24     pass
                                       ownership cases                                     yices
xcor_slot.small             saw_xcor   no preemption finds the      2 ports, 4 contexts    abc pdr   unbounded     pass
                                       suspended slot taken
xcor_slot.default           saw_xcor   as above                     default build          abc pdr   unbounded     pass
xcor_slot.large             saw_xcor   as above                     8 ports, 32 contexts   abc pdr   unbounded     pass
rr_arb.n4                   common     round-robin grant order      4 requesters           abc pdr   unbounded     pass
rr_arb.n16                  common     as above                     16 requesters          abc pdr   unbounded     pass
rr_arb.n32                  common     as above                     32 requesters          abc pdr   unbounded     pass
==========================  =========  ===========================  =====================  ========  ============  =======

2. Running
==========

The proofs are split into a CI set and a slow set. ``make formal`` runs the CI
set, with at most ``FORMAL_JOBS`` solver processes at a time (the basecase and
induction of a k-induction proof count as two), and then prints one line per
proof with its engine, kind, depth or "unbounded", result, CPU time and wall
time, followed by the total CPU time. It fails when any proof fails, errors,
ends undecided or passes its time limit (``FORMAL_TIMEOUT``, 2,400 s of wall
time per proof), when a proof leaves no result line (MISSING), and when a task
of a configuration belongs to neither set (UNLISTED). ``make formal-summary``
prints the table of the CI set again from the last results and fails in the
same cases, so a CI rule can call either. ``make formal-slow`` and ``make
formal-slow-summary`` do the same for the slow set, which runs outside CI, and
``make formal-list`` names the members of both sets. ``make ci`` runs only
the proofs of the CI set that took under two CPU minutes each in their last
runs, listed as ``FORMAL_QUICK`` in ``formal/formal.mk`` and run by ``make
formal-quick``, and ``make signoff`` runs both sets whole. One proof runs alone with
its own target, for example ``make formal-seg_refs.prove8``, and the listed
proofs of one cache folder run together, for example ``make
formal-tc_preempt``.

Each proof leaves its SymbiYosys folder, log and result line in
``build/formal/``. A failing proof leaves its counterexample as
``engine_0/trace.vcd`` in that folder, and a failed induction step leaves
``engine_0/trace_induct.vcd``.

The sets and the last result of each proof are listed in the following
table. The set is quick for the proofs that ``make ci`` runs, CI for the
rest of ``make formal`` and slow for ``make formal-slow``. A CPU time in the
table comes from the proof's own target or from ``make formal`` on six cores
of a machine shared with other work, where proofs took two to six times the
CPU time of an idle machine, and the rows marked with an asterisk were last run
before the cache's touch walks were made per site, on RTL that these proofs
do not read or that changed only in ports they leave free. In the last run of
``make formal`` before that change, ``sched_wait.sites2`` passed its
2,400 s wall-time limit after 560 s of CPU time on a loaded machine, and
passed alone in 590 s of CPU time with ``FORMAL_TIMEOUT=7200``. The CPU time
of a run that is stopped or times out counts only the processes that had
finished.

The slow proofs of the scheduler were run on the current RTL by their own
targets with ``FORMAL_JOBS=2`` and ``FORMAL_TIMEOUT=4500``, at most two at a
time, on an eight-core machine at a load average of 11 to 22. The wall times
of the passing runs were 15 to 54 minutes, so on a loaded machine
sites3_light and sites2_full_bmc need a longer limit than the default of
2,400 s. The run that was stopped and the proofs that were not started are
described with their harness in sections 4.5 to 4.7.

``tc_exclusive.bmc`` was run again with ``FORMAL_JOBS=1`` and
``FORMAL_TIMEOUT=7200`` on the cache that gives the reads of the running
pulse precedence (specification, section 9.3), with one core to itself, and
passed to its depth of 16 in 570 s of CPU time and 550 s of wall time. The run
before it, on a machine at a load average of 16 to 21, reached the 2,400 s
wall-time limit after 14 of its 16 frames, with about an eighth of a core.

==========================  =====  ===============  ===========  =========  =======  ===========
Proof                       Set    Engine           Kind         Depth      Result   CPU time
==========================  =====  ===============  ===========  =========  =======  ===========
tc_preempt.state to back7   quick  smtbmc bitwuzla  k-induction  unbounded  pass     2 to 23 s
tc_preempt.prove4           quick  smtbmc bitwuzla  k-induction  unbounded  pass     5 s
tc_owner.prove              quick  abc pdr          PDR          unbounded  pass     9 s
tc_exclusive_small.prove    quick  smtbmc bitwuzla  k-induction  unbounded  pass     19 s
tc_exclusive_small.prove8   quick  smtbmc bitwuzla  k-induction  unbounded  pass     41 s
tc_exclusive_small.cover    quick  smtbmc           cover        24         pass     46 s
xcor_slot.small to large    quick  abc pdr          PDR          unbounded  pass     1 s or less
rr_arb.n4 to n32            quick  abc pdr          PDR          unbounded  pass     under 2 min \*
sched_wait.borrow2_cover    quick  smtbmc yices     cover        40         pass     2 s
seg_refs.bmc                CI     abc bmc3         bounded      7          pass     328 s \*
seg_refs.prove8             CI     smtbmc yices     k-induction  unbounded  pass     500 s \*
sched_wait.sites2           CI     smtbmc yices     k-induction  unbounded  pass     590 s \*
sched_wait.steady2          CI     smtbmc yices     k-induction  unbounded  pass     533 s \*
tc_lru.prove                CI     smtbmc yices     k-induction  unbounded  pass     280 s
tc_preempt.lemma            CI     smtbmc bitwuzla  k-induction  unbounded  pass     205 s
tc_exclusive.bmc            CI     abc bmc3         bounded      16         pass     570 s
tc_exclusive.cover          CI     smtbmc yices     cover        16         pass     237 s
sched_wait.sites2_alone     slow   smtbmc yices     k-induction  -          not run  -
sched_wait.sites2_drops     slow   smtbmc yices     k-induction  unbounded  pass     1,089 s
sched_wait.sites2_weights   slow   smtbmc yices     k-induction  -          not run  -
sched_wait.sites2_light     slow   smtbmc yices     k-induction  unbounded  pass     1,354 s
sched_wait.sites3_light     slow   smtbmc yices     k-induction  unbounded  pass     2,389 s
sched_wait.sites2_full_bmc  slow   abc bmc3         bounded      100        pass     2,502 s
sched_wait.steady3          slow   smtbmc yices     k-induction  unbounded  pass     1,215 s
sched_wait.steady4          slow   smtbmc yices     k-induction  unbounded  pass     840 s
sched_wait.borrow2          slow   abc bmc3         bounded      -          stopped  1,798 s
sched_wait.borrow2_induct   slow   smtbmc yices     k-induction  -          not run  -
tc_exclusive.prove          slow   smtbmc yices     k-induction  -          unknown  725 s \*
tc_exclusive.pdr            slow   abc pdr          PDR          -          stopped  - \*
==========================  =====  ===============  ===========  =========  =======  ===========

The slow whole-cache attempts at full size end undecided or are stopped
(section 5.4), so ``make formal-slow``, and with it ``make signoff``, fails
until they close. Exclusive ownership is proved unbounded on the reduced
cache of ``tc_exclusive_small`` and to a depth of 16 at full size.

3. Window Buffer
================

3.1 Harness
-----------

``saw_fv_seg_refs`` drives ``saw_seg`` at its real size of 256 segments, with
two sites (``SAW_NUM_PORTS=2``, ``SAW_NUM_CTX=4``). The segment RAMs are cut
points, so their read data is free, because no property depends on window
contents. One segment, chosen freely during reset, is watched. The harness
keeps the state that the claims of saw_ctx give it (free, writing, claiming,
committed with a reference count, or dropped by a site flush) from the ports
alone, so a property stated for the watched segment holds for every segment.

3.2 Properties
--------------

The properties are listed in the following table.

=====================  ===================================================================
Assertion              Statement
=====================  ===================================================================
a_grant_free           a segment is granted only when no claim, writer or window holds it
a_commit_once          a commit notice names a segment whose header was just written, once,
                       with its own site
a_commit_sent          every header written outside a flush is announced in the next cycle
a_writing_held,        a segment held by a capture port or awaiting its claims is held in
a_claiming_held        that state for that site
a_referenced_held      a committed segment with n claims is held with count n, and is
                       neither pending nor free
a_dropped_owner        a segment whose claims a flush dropped stays with its site until it
                       is freed
a_free_free            a segment that the claims see as free is free in the buffer
a_pending_free         a segment waiting to re-enter the free list is referenced by nobody
a_count_total          the free count plus the used counts of all sites is 256
a_free_listed          the free count equals the free segments on the free list
a_site_used            the used count of a site equals its segments not back on the list
a_listed_once          the watched segment is on the free list exactly once when it is
                       free and back on the list, and not at all otherwise
a_list_pointers        the free count matches the distance between the list pointers
=====================  ===================================================================

3.3 Assumptions
---------------

The harness holds its inputs to the protocol of the units around the buffer.
Segments other than the watched one are held to the buffer's own view of them,
which the watched-segment properties show to be the protocol's view. The
assumptions are listed below.

- A reset is applied in the first cycle.
- An allocation request stays high until its answer.
- A row write stays valid and stable until granted, is of kind data, header
  or cancel, names a data row from 1 to W/8, and names a segment granted to
  its own port and not yet committed or cancelled.
- A claim answer names a segment whose commit notice has been seen and whose
  answer has not, with a count of at most CTX_PER_SITE.
- A release names a committed segment with a count above zero, or one whose
  claim answer with a count above zero arrives in the same cycle.
- The window loader reads committed segments only.
- A site flush stays high until the site holds no segment.
- Reserves and quotas are free and may change in any cycle.

The proof is bounded at 7 cycles, enough for a segment to be granted, written
and cancelled or committed, claimed with a count of zero or more, released and
flushed, in any overlap of the two sites. The free list starts full in segment
order, so no segment comes round the list a second time within the depth. The
properties that catch an early free or a double entry (``a_referenced_held``,
``a_free_free`` and ``a_listed_once``) fail in the cycle of the fault, before
the segment could be granted again.

3.4 Unbounded Proof
-------------------

``seg_refs.prove8`` proves every property of section 3.2 by k-induction on a
build with 8 segments, the size of the plan. The task copies the package with
the segment count, the segment ID width and the count width reduced to 8, 3
and 4, checks the copy, and reads the unchanged unit against it. The
watched-segment properties say nothing about the other segments and the
pipeline registers, so an induction step could start from a state that no run
reaches. The invariants of the following table close that gap. With them the
properties are inductive in one step.

==================  ============================================================
Assertion           Statement
==================  ============================================================
a_all_listed_once   every segment is on the free list exactly once when it is free
                    and back on the list, and not at all otherwise
a_all_pending_free  a segment that is picked or waits to re-enter the list is free
                    in the buffer
a_picked_done       a picked segment no longer waits to be picked
a_pick_site         the pick register holds the owner of its segment
a_flushed_used      a site reads as flushed exactly when it holds no segment
a_ok_onehot         at most one port sees a granted allocation in a cycle
a_granted_held      while the grant of the watched segment is shown, the segment is
                    held by the buffer as writing for that port
a_commit_header     the commit notice of the watched segment comes exactly in the
                    cycle after its header was accepted
a_refs_range        the claims of the watched segment are a known state with at
                    most CTX_PER_SITE references
==================  ============================================================

The checker of the unit testbench keeps the claims of every segment, so its
``a_listed_once`` and ``a_pending_free`` cover ``a_all_listed_once`` and
``a_all_pending_free``, and it checks ``a_granted_held`` and
``a_commit_header`` for every segment.

The same induction on a copy with 16 segments did not finish its one-step
induction in 30 minutes, so that size has no task, and the full size of 256
segments was not tried. The bounded proof of section 3.3 checks the full size.

4. Scheduler
============

4.1 Harness
-----------

``saw_fv_sched_wait`` drives ``saw_sched`` with a correlator model of one
next slot and one running pulse. A pulse occupies the correlator for exactly
its nominal work and starts in the cycle after the previous one ends, so
stalls, switch cycles and preemption are left out. The group ends that
saw_xcor reports (``i_boundary``) are free in every cycle in which a pulse
occupies the correlator, because a stalled group can end in any later cycle.
A group end restarts the hold count of a real-time job that waits behind a
background pulse, and the model never preempts at it, so that pulse runs
whole unless the count runs out and the pulse is rewound. Without ``BORROW``
no job is real-time, the hold count stays at zero and the group ends change
nothing. Every context may become
ready in any cycle, and every pulse may be exhaustive or coarse-then-fine. A
ready context stops being ready on its own in the cycle after its pick, or
together with every context of its site (ring room, enable). With
``LONE_DROP`` set, it may also stop alone in any other cycle while another
context of its site stays ready, as it does when a TMPL_BASE write or a
poisoned fill makes it cold or a watchdog aborts its job, and it then stays
not ready for ``LOW_MIN`` cycles, 2 in every task, the cycle of the drop
included. A cold context becomes ready again only after a touch of its whole
template (specification, section 9.5), and an aborted job only after its
drain, so the real minimum is longer. The pick is registered one cycle ahead
of the load (microarchitecture, section 3.4.1), and ready flags that moved
between the contexts of a site in every cycle would keep it stale forever.
With ``LONE_DROP`` clear, a flag never drops alone, which was the only
environment of the harness before the warm-before-run change. One site,
chosen freely during reset, is watched. It waits while one of its contexts
is ready and none of its pulses occupies the correlator, and ``a_wait_bound``
states that the wait never exceeds T_wait of the specification, section 8.4.
With ``DROP_SLACK`` set, ``a_wait_bound_drops`` replaces it and allows one
more cycle for every ready flag that dropped alone during the wait.

With ``BORROW`` set, every job that starts on a site other than the watched one
may be real-time, with any number of pulses. A job ends only after one of its
pulses was picked and all of them have left the correlator. A demotion clears
the real-time flag in the next cycle. A rewind becomes an abandon as saw_ctx
issues it, once neither the pick nor the offer names the context, and the
context is not ready until then. B is then the number of other sites.

The builds are listed in the following table. The scheduler sees the window
only through the pulse work, so the proofs use short pulses. In every proof
but sites2_weights, sites2_light and sites3_light each weight is at least the
one whose credit covers an exhaustive pulse, so V_s of T_wait is 1, no X_t
term applies and no visit tests the projected deficit (specification,
sections 8.2 and 8.4). With ``LIGHT`` set, as in those three, a weight may be
as low as 0, which the scheduler takes as 1, and ``a_wait_bound_drops``
checks T_wait with its V_s and X_t terms (section 4.7).

===============  =====  ========  =====  ========  ===========  =======  ========
Proof            Sites  Contexts  Q      W_EXH     Modes        Weights  T_wait
===============  =====  ========  =====  ========  ===========  =======  ========
sites2           2      4         2048   32        both         4 to 6   at most
                                                                         80
steady2          2      4         2048   32        both         4 to 6   at most
                                                                         80
steady3          3      6         2048   16        exhaustive   2 to 3   at most
                                                                         80
steady4          4      4         2048   16        exhaustive   2        96
borrow2          2      2         16     8         exhaustive   1 to 2   at most
                                                                         64
sites2_weights   2      4         2048   16        exhaustive   0 to 3   at most
                                                                         80
sites2_light     2      4         2048   32        both         0 to 1   96
sites3_light     3      6         2048   16        exhaustive   0 to 1   96
sites2_full_bmc  2      4         2048   32        both         0 to     8,224
                                                                255
===============  =====  ========  =====  ========  ===========  =======  ========

The steady proofs keep the watched site backlogged from reset on. The others
let it become backlogged at any time, in particular after another site has run
alone. sites2, steady2 and steady3 keep ``LONE_DROP`` clear, and sites2_alone
and sites2_drops set it on the build of sites2, without and with
``DROP_SLACK``. The three proofs with ``LIGHT`` set both. steady4, borrow2
and borrow2_induct have one context per site, where no flag can drop alone,
so ``LONE_DROP`` makes no difference to them.

4.2 Invariants
--------------

The wait bound is proved by k-induction with a depth above the longest wait.
The assertions of the following table strengthen it, and each is proved with
it. They hold without ``BORROW``, where no job is real-time.

==================  ===========================================================
Assertion           Statement
==================  ===========================================================
a_pending_held      the pending work of a site equals the work of its pulses
                    in the offer register, the next slot and the rest of the
                    running pulse
a_flight_held       the flight counts of a context equal its pulses in the
                    offer register and the two slots
a_credit_cap        the deficit of a site never exceeds one credit
a_debt_floor        the deficit less the pending work stays above -W_EXH
a_next_turn         the offer and the next slot hold pulses of the turn site
                    only
a_no_rt_turn        no real-time turn is held
==================  ===========================================================

``a_debt_bound`` states that the deficit of every site stays at or above
-(2Q + W_EXH), and ``a_pending_range`` that the pending work of a site stays
at or below 16 W_EXH, in every build. Assertions on the ranges of the watched site,
the weights, the turn, the round-robin pointers, the settle counter and the
slot contents rule out states with no meaning.

4.3 Results
-----------

The deficit rule of the first design added a credit at every visit, so a site
that was visited again while the other sites were idle banked credit ahead of
them. With weights 4 and 4 a site that became backlogged waited 90 cycles
against a T_wait of 64 (design review, P1). A visit now leaves at most one
credit.

That cap alone failed too, at step 122, which the earlier bounded proof of
depth 110 did not reach. The shortest trace is given below.

========  ===================================================================
Step      Event
========  ===================================================================
3         site 0 holds a credit of 32 but has no ready pulse, so its deficit
          is clamped to 0, while its credit flag, registered from the previous
          deficit, stays set for one more cycle
4         site 0 becomes ready and dispatches with that stale flag, so its
          deficit ends at -32, one whole pulse of debt
57        site 0 becomes backlogged behind a pulse of site 1
71        its visit adds 32 and leaves it at 0, so it needs a second visit
122       the wait of site 0 passes T_wait = 64
========  ===================================================================

The credit flag is now cleared in the cycle of the clamp, and the registered
pick checks the flag a cycle after the ready flag is seen, so no site
dispatches without credit.

The induction step of ``steady4``, with one context per site, found that the
round-robin pointer of a site took the low bit of the global context number.
With one context per site that bit is 1 for every odd site, which names no
context of the site, so the site could keep a stale pick and never load. The
pointer now takes the context number modulo the contexts per site. Builds with
two or more contexts per site were not affected.

The rewind and demote strobes of saw_sched are registered, so the job table
sees an abandon or a demotion one cycle after the decision, and the projected
deficit (the deficit less the pending work) is formed once and feeds both the
credit flag and the borrowing flag. The induction depths of the scheduler
proofs and their results on the current RTL are listed in the following
table, and their CPU times in section 2.

==============  ============  ===========  ======  =======
Proof           Engine        Kind         Depth   Result
==============  ============  ===========  ======  =======
sites2          smtbmc yices  k-induction  90      pass
steady2         smtbmc yices  k-induction  90      pass
steady3         smtbmc yices  k-induction  90      pass
steady4         smtbmc yices  k-induction  106     pass
borrow2         abc bmc3      bounded      80      stopped
borrow2_induct  smtbmc yices  k-induction  56      not run
==============  ============  ===========  ======  =======

4.4 Real-Time Borrowing
-----------------------

The borrowing term of T_wait rests on the debt limit of section 8.4 of the
specification. The first design let a site start a real-time job with its
deficit just above -Q while background pulses of its own were still waiting
to be charged, and let a real-time job keep a pulse in the next slot when it
reached Q cycles of occupancy, so the debt could reach 2Q plus several pulses.
A job now starts only when the deficit less the pending work is above -Q, and
dispatches a further pulse only while its occupancy and the nominal work it
has in flight stay under Q. At nominal speed a demoted job then leaves one
pulse to finish, and the debt stays within 2Q + W_EXH.

``borrow2`` checks ``a_wait_bound`` with B of 1 and ``a_debt_bound`` on a build
with a window of 8 samples, 8-cycle pulses and a Q of 16, the smallest in which
a real-time job runs several pulses. With a Q of 128 or less the abandon leads
of saw_sched are Q/4 and Q/2 instead of 24 and 64 cycles. There the debt limit
is 40 cycles and T_wait at most 64, and the depth of 80 cycles covers debt
built up from reset and every wait that begins in the first 16 cycles. The
proof found that a job that ended in the cycle its pulse was picked left its
context holding the real-time turn, although the next job of the context was
not real-time. The context then dispatched real-time pulses that no occupancy
counted, and the debt of its site grew without limit (step 47). The turn is now
held only by a context whose job is real-time. A second trace ended real-time
jobs of the other site in every cycle, so its real-time flag changed every
cycle and kept every registered pick stale, and the watched site waited past
T_wait at step 58. A background pick now loads even when a real-time job has
become ready since it was registered. A context can still change between real-
time and background work in every cycle if its jobs end that often, which
saw_ctx does not do, and the harness rules it out.

``borrow2_induct`` proves ``a_wait_bound`` and ``a_debt_bound`` with
borrowing unbounded, by k-induction with a depth of 56 cycles on the build of
``borrow2``, with the invariants of the following table. They are asserted
only with ``INDUCT`` set, and each is proved with the bound.

=====================  ========================================================
Assertion              Statement
=====================  ========================================================
a_watch_floor          the watched site, which has no real-time work, keeps its
                       deficit less its pending work above -W_EXH
a_borrow_pending_held  the pending work of a site equals the work of its pulses
                       in the offer register and the correlator, or is left
                       from an abandon while the site has no pulse in flight
a_borrow_flight_held   the flight counts of a context are at most its pulses
                       in the offer register and the correlator
a_borrow_occ_range     the occupancy count of a context stays at or below Q
a_borrow_wait_range    the wait count of a context stays at or below Q
a_borrow_watch_bg      no context of the watched site is real-time or has a
                       real-time pulse in flight
a_pending_range        the pending work of a site stays at or below 16 W_EXH
=====================  ========================================================

Without ``a_watch_floor`` the induction step fails at every length up to 72.
The failing step starts the watched site with a deficit of -32, which a site
without real-time work never reaches, so it needs two visits and waits 65
cycles against a T_wait of 64. With it the induction step holds from a length
of 51 cycles on. Two earlier attempts ran PDR under a limit of 1,500 s and did
not close. Both proved the range, credit-cap and slot assertions and left
``a_wait_bound`` and ``a_debt_bound`` of both sites open, the first on the
build as it is (``borrow2_pdr``, frame 38) and the second on a copy of
saw_sched with the deficit narrowed from 20 to 10 bits, the pending work from
16 to 8 bits and the wait counter of the harness from 12 to 8 bits
(``borrow2_narrow``, frame 51, with ``a_pending_range`` open as well). Their
tasks were removed once the induction closed.

In the unit testbench ``a_watch_floor`` is checked for every site that has had
no real-time job since reset, with the cycles charged beyond the pending work
added, and the held-work and flight checks run only until the first rewind,
abandon or stall. In ``make test-unit-sched`` that leaves 829 cycles in which
they are checked with real-time work present.

4.5 Ready Flags Dropped Alone
-----------------------------

When a ready flag drops alone, the site keeps its deficit round-robin turn
while another of its contexts is ready, and its deficit and credit flag do
not change. A real-time turn held by the context is given up in the next
cycle, its real-time wait is cleared unless a pulse it dispatched before
still waits for its first MAC cycle, and the occupancy of its job grows only
while pulses it dispatched before occupy the correlator (specification,
sections 8.1 and 8.3). The one effect on the other contexts comes from the
registered pick. When the dropped context is the pick in its load cycle,
nothing loads in that cycle and the fresh selection loads in the next.

``sites2_alone`` was not run on the current RTL. On the RTL before the
repayment of passed-over sites (specification, section 8.2), its induction
step failed on ``a_wait_bound`` at its depth of 90, and its base case passed
the 2,400 s wall-time limit at step 83 without a failure. The same violation
is reached from reset in 109 cycles. A directed simulation of the
harness in Verilator, which is not kept in the project, drove the inputs of
the following trace with every assumption of the harness checked as an
assertion. Site 0 is watched, with weight 4, and site 1 has weight 5,
so T_wait is 8 x 5 + 32 = 72 cycles. The trace is given in the following
table.

=========  ==================================================================
Cycle      Event
=========  ==================================================================
6 to 40    a pulse of context 2 (site 1) is loaded and runs, and site 1 has no
           other ready context
34         site 0 becomes ready, the turn moves to it and it receives its
           credit
35         site 0 is not ready for one cycle, so its deficit is clamped to
           zero and its credit flag drops
36         site 0 is ready again and its wait begins, with the turn still
           settling
37         the turn moves to site 1, whose positive deficit is set to one
           credit (40) while its pulse has 4 cycles left
39         site 1 has no ready context during the settle cycles
40         context 2 is ready and the pick registers it
41         context 2 drops alone (its template is swapped) while context 3
           becomes ready, so the registered pick is stale and nothing loads
42         context 3 loads, and its pulse runs from cycle 45 to 76
77 to 108  a second pulse of context 3 runs, because the projected deficit
           of site 1 was still positive, and the pulse of site 0 waits in
           the next slot
109        site 0 starts after a wait of 73 cycles
=========  ==================================================================

Without the drop in cycle 41, context 2 loads in that cycle and site 0 starts
after exactly 72 cycles, which ``sites2`` proves to be the largest wait when
no flag drops alone. The bound has no cycle of slack there, and a stale pick
of another site costs one. saw_sched behaves as the microarchitecture
document, section 3.4.1, describes it, so this is a gap of the specification
and not a fault of the unit. T_wait of section 8.4 does not count the cycle
that a ready flag dropped alone can cost, and the specification now adds one
cycle for every such drop during the wait (term R of section 8.4). With one
cycle allowed for every flag that dropped alone during the wait, whether or
not its pick went stale, ``sites2_drops`` proves ``a_wait_bound_drops`` on the
same build by k-induction of depth 90. ``a_wait_bound`` of ``sites2_alone``,
the bound without R, stays in the slow set as a known failure that shows why
the term is needed.

The scheduler bench covers the same case in the default build. In half of
the load cycles of a run of 270,000 cycles with every context of the four
sites backlogged, it makes the registered background pick cold for 2 to 301
cycles, and checks the shares against the weights, the order of the first
200 dispatches against the reference round robin and the wait of every site
against T_wait. A second case makes a real-time job cold while it holds the
real-time turn, once with its first pulse in flight and once in the load
cycle of its second pulse, while another context of its site stays
backlogged. The harness does not model the abort that follows a poisoned
fill or a watchdog expiry, whose abandon is not preceded by a rewind, nor a
flag that drops for ring or record room and returns in the next cycle.

4.6 Hold Restart
----------------

A background pulse that holds a waiting real-time job for HOLD_MAX cycles
without a group end is rewound (specification, section 8.3), and every group
end restarts the count. HOLD_MAX is 32 cycles, or Q/4 in the short-quantum
builds, which makes it 4 cycles in the build of borrow2. The harness tied
the group-end input low before, so every such pulse was rewound once the
count ran out. With the input free, ``borrow2_cover`` reaches a group end
that restarts a running count at step 17 (``c_hold_restart``) and one in the
cycle in which the count has run out, where it holds the rewind off, at step
20 (``c_hold_limit_restart``).

In the build of borrow2 each site has one context and only the site that is
not watched has real-time jobs, so the only background pulse that a real-time
job can wait behind is one of the watched site, which is served while that
pulse runs. A group end then decides only whether that pulse runs whole or is
rewound. It changes nothing while the watched site waits, only the state in
which its next wait begins.

On the current RTL ``borrow2_cover`` passes (section 2). ``borrow2`` was
stopped in frame 76 of 80 after 33 minutes of wall time, when the runs were
closed, with no failure in the frames before it, so it gives no result.
``borrow2_induct`` was not run on the current RTL, and the unbounded wait
bound and debt limit with borrowing are not proved on it. The unit testbench
checks the assumption on the group ends as ``a_env_boundary_occupied`` of
``saw_sched_wait_sva``.

The harness leaves the withdraw request of ``saw_sched`` open and
ties the correlator's withdraw report low, so its correlator never takes a
pulse back from the next slot and a real-time job that would withdraw one
waits for the hold count instead. No proof covers the withdraw, which the
scheduler and correlator benches check (``make test-unit-sched``, ``make
test-unit-xcor``).

The harness also ties ``i_abandon_final`` of ``saw_sched`` low,
because its job table never aborts a job, so the owed state of each site
stays clear and no proof covers the charge, which the scheduler bench checks
against its ledger (``make test-unit-sched``).

4.7 Light Weights
-----------------

WEIGHT_s takes every value from 0 to 255, and 0 acts as 1, so the credit of
a visit runs from 8 to 2,040 cycles. A site whose credit is below W_EXH (a
weight below 64 in the default build) needs several visits to clear the debt
of its last pulse, which can reach W_EXH less one cycle, and every other
site runs up to one credit at each of those visits. T_wait of the
specification, section 8.4, counts these visits with its factor V_s. A turn
that passes over such a site while it has work ready gives the next site the
projected-deficit test of section 8.2, which adds the credit to a deficit
that still holds the uncharged part of its running pulse, and the X_t term
allows that site one more pulse. With every credit at least W_EXH, V_s is 1,
no X_t term applies and the bound is the one the other proofs check.

A random simulation of the harness in Verilator, which is not kept in the
project, ran the configuration of sites2_weights and, with coarse-then-fine
pulses as well, the build of sites2 with weights 0 to 6. Ready flags rose and
dropped at random, whole sites dropped, and a flag dropped alone stayed low
for ``LOW_MIN`` cycles, with every assumption and assertion of the harness
checked. Over 4,000 runs of 3,000 cycles each on the first build and 3,000
on the second, waits passed the former T_wait by up to 10 cycles on the first
and by up to 112 cycles on the second, and passed a bound with the X_t term but
without V_s by up to 80 cycles on the second, where V_s reaches 4. None passed
the bound of section 8.4, and the longest waits reached it exactly on the
first build. No run needed the X_t term, and neither did a bounded run of
the configuration of sites2_weights with the term left out (``abc bmc3``,
depth 90, on a scratch copy of the harness, passed). It is kept, because by
the visit rule the site after a light site can hold such a credit when the
waiting site drops all its ready flags and becomes ready again, which starts
a new wait, and no proof bounds that credit more closely.

``sites2_weights`` proves ``a_wait_bound_drops`` with the bound of section
8.4 by k-induction of depth 90, with lone drops, one cycle allowed per flag
dropped alone and free group ends as in sites2_drops. Its build has two sites
with two contexts each and a W_EXH of 16 cycles (a window of 16 samples and
two phases), so weights 0 and 1 give a credit below one pulse and weights 2
and 3 one at least as large. Light, heavy and mixed pairs all occur, and V_s
reaches 2. Coarse-then-fine pulses of this build take 28 cycles, more than
W_EXH, so its pulses are exhaustive, as in steady3. Weights up to 3 keep
T_wait at or below 80 cycles, within the depth of 90.

``sites2_light`` proves the same bound on the build of sites2 itself (W_EXH of
32 cycles, both modes) with weights 0 and 1, which both give a credit of 8
cycles, so V_s is 4 and every X_t term applies, and T_wait is 96 cycles. Its
induction depth is 106. ``sites3_light`` proves it on three sites of two
contexts each, with the W_EXH of 16 cycles and the exhaustive pulses of
sites2_weights and weights 0 and 1, where V_s is 2, every X_t term applies
and T_wait is 96 cycles, by k-induction of depth 106. Weights up to 3 on the
build of sites2 would give waits up to 160 cycles, and a heavy weight beside
a light one up to 192, which would need depths that have not been tried.
Weights above those of the three proofs give longer waits than any induction
depth that has been run, and no proof covers them, nor four or more sites
with light weights.

With ``LIGHT`` set, ``a_credit_cap`` does not hold, because the
projected-deficit test can add a credit to a positive deficit. The
invariants of the following table take its place.

==================  ===========================================================
Assertion           Statement
==================  ===========================================================
a_projected_cap     the deficit less the pending work of a site never exceeds
                    one credit
a_carry_cap         the deficit of a site never exceeds one credit plus the
                    rest of its pulse that occupies the correlator
==================  ===========================================================

On the current RTL ``sites2_light`` and ``sites3_light`` passed in 1,354 s
and 2,389 s of CPU time and 24 and 42 minutes of wall time.
``sites2_weights`` was not run on it. On the RTL before the repayment of
passed-over sites it passed in 2,209 s of CPU time.

The same bound with the weights free over their whole range, 0 to 255, was
attempted on the build of sites2, where T_wait reaches 8,224 cycles (a light
site needs four visits behind a weight of 255), with the wait count of
the harness widened to 16 bits for these runs. The k-induction of depth 90
(smtbmc yices) failed its induction step after 8 minutes, because a wait
that outlasts the depth is not bounded by the invariants of the harness.
A second attempt with abc pdr was stopped undecided after 31 minutes at
frame 38, with its clause sets still growing. Neither is kept. ``sites2_full_bmc`` keeps the
deepest bounded run that finished, abc bmc3 to a depth of 100 cycles, which
runs in ``make formal-slow``. On the current RTL it passed in 2,502 s of
CPU time and 54 minutes of wall time. It checks the wait bound for every
weight pair only for waits that start and end within those 100 cycles, and
the invariants of the harness over them.

The scheduler bench checks the same bound in the default build. The wait
checker bound to saw_sched (``saw_sched_wait_sva``) counts the wait of every
site whenever the weights hold still, whatever their value, and checks it
against T_wait with its V_s and X_t terms. The share cases of ``make
test-unit-sched`` also check the longest wait of every site against the
bound that the testbench computes. The longest waits of the last run (49,995
checks, none failed) are given in the following table, with T_wait and the
former bound.

=================  ======  =======  =======  ============
Weights            Site    Longest  T_wait   Former bound
=================  ======  =======  =======  ============
8, 40, 80, 128     0       15,872   18,944   3,520
                   1       3,584    6,528    3,264
                   2       2,048    4,480    2,944
                   3       2,048    4,096    2,560
232, 8, 8, 8       0       1,536    3,264    1,728
                   1 to 3  15,872   18,944   3,520
64, 64, 64, 64     each    1,536    3,072    3,072
=================  ======  =======  =======  ============

The model's ``wait_bound()`` follows section 8.4, and its self-test, which
``make -f dv/top/top.mk build/top/model.ok`` runs ahead of every top-level
run, checks it against the longest run of other sites' pulses between two
pulses of one site in ``share_order()`` for six weight sets. With weights 1
and 255, site 0 waits 130,560 cycles there against a T_wait of 131,584, and
the former bound gave 2,552.

5. Template Cache
=================

5.1 Harnesses
-------------

The replacement proofs drive ``saw_tc_repl`` at its real size of 8 ways, and
one task of the preemption proof also at 4 ways (section 5.3). All
accesses go to one set (two in ``tc_owner``), the other sets stay unused, and
the harness keeps the tag of each way in place of the tag RAM. As in the
cache, a tag holds the line and its owning context, a lookup hits only a valid
way whose tag names the line and the requesting context, and a miss installs
the line at the victim for the requester. The build has two sites of two
contexts each (``SAW_NUM_PORTS=2``, ``SAW_NUM_CTX=4``), and the set index skew
plays no part in a one-set harness. A touch line reaches ``saw_tc_repl`` as
the same access or install as a read of its context, so these harnesses
cover touches with no input of their own.

5.2 LRU Equivalence
-------------------

``saw_fv_tc_lru`` makes every access from one context, to any of 16 lines,
with flash invalidates of that context in any cycle. A plain LRU stack of 8
lines is kept beside the set. The properties are listed in the following
table.

===============  ==============================================================
Assertion        Statement
===============  ==============================================================
a_hit_equal      an access hits exactly when it hits in the LRU stack
a_evict_equal    a miss evicts a valid line exactly when the LRU stack is full
a_victim_equal   the evicted line is the least recent line of the LRU stack
a_state_equal    the valid ways are the youngest, and the way of age k holds
                 entry k of the stack
===============  ==============================================================

5.3 Preemption Bound
--------------------

``saw_fv_tc_preempt`` runs two copies of the set and starts at the preemption,
from any consistent state of two equal copies instead of reset. In that state
the ages form a permutation, every valid line is owned by the context in its
tag, and no two valid ways hold one tag. Lines of all four contexts may be
present, and one line address may be held by several contexts at once, so
every cache state is a preemption point. During the preemption only the first
copy sees accesses, all from context 1. After the resumption both copies see
the same accesses, all from context 0. Each context has 16 lines, twice the
ways, so either context can evict its own lines. The assertion
``a_extra_bounded`` states that the misses of context 0 after the resumption
in the first copy exceed those in the second by no more than the number of
distinct lines context 1 accessed during the preemption, hits included. It
holds for every line, with no assumption on which lines context 0 reuses.
``a_copy_consistent`` and ``a_copy_consistent1`` state that both copies stay
consistent.

For the induction the harness keeps proof registers beside the copies. Each
copy has a stack of the ways that hold lines of context 0, youngest first,
with the position of each such way and the depth of the stack. An access of
context 0 moves its way to the front exactly as the ages move, and a line it
brings in enters in front of every entry. A line of context 0 that context 1
evicts leaves the stack from its end. Each line of context 0 in the first copy
is linked to the way of the same line in the second, and each line of the
second within the depth of the first is linked back. An access after the
resumption links the two ways it touches. The start state holds the stacks
that sort the lines by age, which are unique, and links every way to itself.
The invariants are listed in the following table.

====================  ==========================================================
Assertion             Statement
====================  ==========================================================
a_stack, a_stack1     in the first (second) copy every line of context 0 has a
                      position below the depth, the entry at each position
                      below the depth is such a line at that position, and the
                      depth is their count
a_order, a_order1     of two lines of context 0 in a copy, the younger has the
                      lower position
a_prefix              the depth of the first copy is no more than that of the
                      second, and each line of context 0 in the first copy sits
                      at its link in the second, with the same tag and position
a_prefix_back         each line of context 0 in the second copy at a position
                      below the depth of the first sits at its back link in the
                      first, with the same tag and position
a_touched             during the preemption, a touched line missing from the
                      first copy leaves the stack of the first copy empty
a_gap                 during the preemption there is no extra miss and the
                      depth difference is at most the lines touched, and after
                      it the extra misses plus the depth difference are at most
                      the lines touched
a_lemma               in the cycle of an access, a hit of context 0 in the first
                      copy is a hit at the linked way of the second at the same
                      position, a line of context 0 that only the second copy
                      holds lies at or beyond the depth of the first, and an
                      install over a line of context 0 evicts the last entry
====================  ==========================================================

Together they say that the lines of context 0 in the first copy are the
youngest of its lines in the second, in the same order. Context 0's lines are
evicted oldest first and reordered only by its own accesses, so each line
that context 1 brings in shortens that prefix by at most one, and a touched
line is evicted only once the prefix is empty. After the resumption a line
that only the second copy holds misses in the first, which then holds fewer
lines of context 0 and evicts a line of another context, so each extra miss
lengthens the prefix by one. The harness has no timer or epoch, and the miss
difference and the touched lines are bounded by the lines of one context, so
no counter needs to be abstracted.

The properties are proved by induction of depth 1, split over the tasks of
the following table. Each task asserts some of the properties and assumes
that all of them held in the cycle before, so together the tasks are one
induction over all of them. ``lemma`` assumes the other properties in the
same cycle instead, because ``a_lemma`` follows from them without a step.
The CPU times are those of ``make formal-tc_preempt`` with
``FORMAL_JOBS=2``.

============  =================================================  ========
Task          Assertions                                         CPU time
============  =================================================  ========
lemma         a_lemma                                            88 s
state         a_extra_bounded, a_copy_consistent,                7 s
              a_copy_consistent1, a_stack, a_stack1,
              a_touched, a_gap
order         a_order, a_order1                                  23 s
link          a_prefix                                           7 s
back0 to      a_prefix_back, one way each                        2 to 3 s
back7
prove4        every assertion in one induction, 4 ways           5 s
============  =================================================  ========

``prove4`` reads the unchanged unit against a copy of the package with 4 ways
(ages and way numbers of 2 bits), which the task checks, and proves every
property in one induction without the split, as a check of the split. At 8
ways the same single induction was stopped after 3 minutes.

The proof closed after three changes, each found by timing the induction one
property at a time. The earlier forms of the harness compared the copies by
searching one for the lines of the other and ordered the lines by a count of
younger lines or pair by pair, and none of their inductions finished in 14
minutes with yices, boolector or bitwuzla, nor their PDR in 5 minutes. The
position of each line replaced the search and the counts, the links replaced
the search for a line's partner, and ``a_lemma`` gave every task the facts
about the current access that each would otherwise derive through two
lookups. Bitwuzla closes the order properties in under 30 s, where yices did
not finish them in 5 minutes.

The proof was run once against a copy of ``saw_tc_repl`` with the ownership
bit taken out of the victim key, which is plain LRU. The induction of
``prove4`` then fails, and a bounded run of the same harness at 4 ways finds
``a_extra_bounded`` violated in the fourth cycle after the preemption.

5.4 Exclusive Ownership
-----------------------

``saw_fv_tc_owner`` accesses two sets from all four contexts, with probes that
invalidate one line and flash invalidates by context or by site in any cycle.
It keeps its own model of the valid bit and owner of every line. The
properties are listed in the following table.

=================  ============================================================
Assertion          Statement
=================  ============================================================
a_one_owner        a valid line has one owner, the context that brought it in,
                   which is the context named in its tag
a_hit_own          a hit is on a line of the requesting context
a_unique_tag       no two valid ways of a set hold the same line and owner
a_flushed_clean    from a flash invalidate of a site or context until its next
                   access, no valid line is owned by it, including a line
                   installed in the cycle of the flash
=================  ============================================================

The whole-cache harness and the reduced one of ``tc_exclusive_small`` share
the instance, the input assumptions, the tag-RAM stand-ins and the logic of
``a_unique_tag``, ``a_gone_lines`` and ``a_gone_requests`` through
``formal/tc_exclusive/saw_fv_tc_exclusive_common.svh``.

``saw_fv_tc_exclusive`` checks the same ownership through the whole of
``saw_tc``, with its lookup pipeline, skewed set index, miss registers,
merges, site touch walks, swaps, purges, per-slot read order and cancels.
Reads use four tags in address sets 0 to 7 from all four contexts and any of
the three slots, with either epoch, and the running slot and the cancel lines
are free in every cycle. Each context's copies therefore fall into its own
eight sets of the index, and every template starts at set 0. The RAM
wrappers are cut points, the tag RAMs are modelled in the harness with the
wrapper's timing over the 32 sets in use, and fills return with any response
code. A touch names a context of its own site and carries any generation,
and a site offers its next touch only once the end of the previous one has
been reported. Its properties are ``a_unique_tag``, ``a_owner_site`` (a valid
line is owned by the context in its tag and lies in a set in use),
``a_gone_lines`` (no valid line owned by a context or site from its flash
until a read of it enters the lookup or a touch of it is accepted) and
``a_gone_requests`` (no miss register still requests for such a context).
It also asserts shorter forms of the invariants ``a_gone_queued``,
``a_gone_touch``, ``a_gone_pipeline``, ``a_slot_range`` and ``a_fill_state``
of the reduced proof below, and ``a_addr_range``, which states that every
line address held in a miss register, an order queue, the lookup pipeline,
the read buffer, a touch walk or its retry queue, or the purge state lies in
the modelled sets.

The whole-cache proof at this size is bounded at 16 cycles
(``make formal-tc_exclusive``). In 16 cycles a read can miss, take a miss
register, send its address, receive four beats and be installed, with a flash
invalidate, a cancel, a touch or a swap at any point, but a second fill of
the same line does not fit. The unbounded attempts at this size, which are
the ``prove`` and ``pdr`` tasks of its sby file and the ``prove`` task run by
hand with bitwuzla at depth 2, are listed in the following table. None
closed. Each failed step started from a state that no run from reset
reaches, and the invariants that each one lacked are those of the reduced
proof.

==================================  ===============  ============================
Attempt                             Engine           Outcome
==================================  ===============  ============================
k-induction, depth 6, invariants    smtbmc yices     step fails on a replay
a_gone_* and a_addr_range                            arbiter holding slot 3
as above with a_slot_range          smtbmc yices     step fails on a pending
                                                     address phase that names a
                                                     free miss register
as above with a_fill_state          smtbmc yices     step fails on a_fill_state
                                                     itself after 12 minutes
as above, depth 2                   smtbmc bitwuzla  step fails on a_unique_tag,
                                                     from an install sequence
                                                     in unused encodings
as above, with legal encodings and  smtbmc bitwuzla  step fails on an install
install checks                                       whose tag read data is not
                                                     the tag memory of its set
as above, with the tag read data    smtbmc bitwuzla  step fails on an empty order
                                                     queue whose issue pointer
                                                     lies outside its head and
                                                     tail
as above, with the issue pointer    smtbmc bitwuzla  step fails on a touch in the
between head and tail                                lookup that carries slot
                                                     number 3
as above, with a slot number in     smtbmc bitwuzla  step fails on a replay that
range in every lookup operation                      rewinds its order queue to
                                                     an entry before the head
PDR with a_gone_* and a_addr_range  abc pdr          stopped after 25 minutes in
                                                     frame 9
k-induction, depth 2, with the      smtbmc bitwuzla  step fails on a_addr_range
invariants of the reduced proof,                     after 16 minutes, twice,
on the current cache                                 the second time with a
                                                     check of the retry queue
                                                     pointers added
==================================  ===============  ============================

The harness has about 15,700 flops. All but the last attempt ran on the
cache before the touch walks were made per site, and the last one on a
scratch copy of the harness, whose added invariants are not kept because
the step did not close. On the current cache
``make formal-tc_exclusive.bmc`` and ``make formal-tc_exclusive.cover``, with
``FORMAL_JOBS=1`` on a loaded machine, passed in 546 s and 208 s of CPU time.

Touches are walked per site, with a retry queue in each walk. The replacement
proofs read only ``saw_tc_repl`` and were run again on that design by
``make formal-tc_lru``, ``make formal-tc_owner`` and ``make formal-tc_preempt``,
and every task passed, in 1,622 s, 137 s and 2,039 s of wall time (summed over
the tasks) on a loaded machine.

**Reduced cache.** ``saw_fv_tc_exclusive_small`` proves the obligation
unbounded on the same ``saw_tc`` RTL at a reduced size, changed by package
parameters only. Its sby script writes a copy of ``saw_pkg.sv`` with the
values of the following table, checks that each was replaced exactly once,
and reads the copy in place of the package, as ``tc_preempt.prove4`` does for
its ways. The build macros are those of the other cache proofs. The task
``prove8`` repeats the proof with 8 sets of the full 8 ways, through
``TC_SETS`` of 8, ``TC_SET_W`` of 3 and ``AXI_ADDR_W`` of 11.

==========================  ==========  =========  ==========================
Parameter                   Full size   Reduced    Effect
==========================  ==========  =========  ==========================
``TC_WAYS``, ``TC_WAY_W``   8, 3        4, 2       4 ways
``TC_SETS``, ``TC_SET_W``   128, 7      4, 2       4 sets
``AXI_ADDR_W``              40          10         2-bit tags, 16 lines
``SAW_NUM_PORTS``           4           2          2 sites
``SAW_NUM_CTX``             16          4          4 contexts, 2 per site
``SAW_WIN_LEN``             64          32         order queues of 8 entries
``SAW_NUM_PHASES``          16          4          templates of 8 lines
==========================  ==========  =========  ==========================

With two context bits and two index bits the skew maps every context's copy
over all four sets, so the lines of all four contexts compete for the same
16 ways. The four miss registers, the three order queues, the retry queue
and touch walk of each site and the purge sequence keep their full logic.
The tag RAMs are modelled over all four sets, so no address constraint is
needed. Every input is free in every cycle except for the following
assumptions.

- A reset is applied in the first cycle.
- A read or maintenance request holds, unchanged, until it is taken.
- Reads and the running slot name one of the three slots.
- A swap never names a context whose swap is still pending.
- Read data arrives only for a burst whose address was accepted, while
  ``o_rready`` is high, and never with EXOKAY. The last beat of a burst is
  its fourth.
- A touch names a context of its own site, and a site offers its next touch
  only once the end of the previous one has been reported.

Reads name any line, context, slot and epoch. Maintenance carries any
operation, base and generation, including context and site invalidates and
purge requests. Swaps carry any old base, the context generations and slot
bases are free, and fills answer with any response code. A context counts
as invalidated from a flash of it or of its site until a read of that
context enters the lookup or a touch of it is accepted, so a site reset
covers each of its contexts until that context itself is requested again.
The properties are listed in the following table.

=================  ============================================================
Assertion          Statement
=================  ============================================================
a_unique_tag       no two valid ways of a set hold the same line of the same
                   context
a_owner_tag        a valid line is owned by the context named in its tag
a_gone_lines       no valid line is owned by an invalidated context
a_gone_requests    no miss register in use holds a requester bit of an
                   invalidated context
=================  ============================================================

The induction uses the invariants of the following table, which tie the
install sequence, the lookup's tag read data, the order queue pointers and
the fill registers to the miss registers and the harness's models.

=================  ============================================================
Invariant          Statement
=================  ============================================================
a_codes            the install phase, the lookup operations and the miss
                   register states hold legal encodings
a_slot_range       every slot or stream number held in the read buffer, the
                   lookup pipeline, the miss registers and the replay arbiter
                   names one of the three slots
a_install_seq      the install, its upper half and its bubble occupy the issue
                   stage and lookup stages together. An install in the lookup
                   names a resolving miss register with its line and context,
                   and a resolving register has its install in the lookup.
a_tag_read         a lookup operation in the compare stage has the tag read
                   data of its set, and one in the decision stage has the
                   match bits of its set's tag memory, both with the skewed
                   set of its context and line
a_fill_state       a pending address phase names a register that waits for
                   it, the bursts open in the harness are those of the
                   registers taking data with equal beat counts, and a
                   register waiting for its address phase has a beat count of
                   zero
a_gone_touch       no touch walk that runs or waits for its purge, and no
                   touch in the holding register, belongs to an invalidated
                   context
a_gone_pipeline    no read, replay, fetch or touch in the lookup that is not
                   marked aborted belongs to an invalidated context
a_gone_queued      no order queue entry outside the error state belongs to an
                   invalidated context
a_order_pointers   per order queue, the issue pointer lies between head and
                   tail, the queued entries and the reads in the lookup fit
                   the queue, and the issued entries are exactly the replays
                   and error replies of the queue's epoch in the compare and
                   decision stages and the entry popping behind them, in
                   queue order and with the context of their entries
=================  ============================================================

The proofs are ``tc_exclusive_small.prove`` and
``tc_exclusive_small.prove8``, k-induction of depth 2 with bitwuzla. On the
current cache, run by their own targets with ``FORMAL_JOBS=1``, they passed
in 17 s and 41 s of CPU time and 40 s and 108 s of wall time, so both run
in ``make formal``. ``tc_exclusive_small.cover`` reaches, within
24 cycles, an install, a site invalidate of a site that holds lines, an
install for a site after its invalidate, a merge into a register with its
requester bit set and one with the bit cleared, an install of a register
taken by a touch, an install into a set that holds a line of another
context, a reported touch end and a dropped fill. It passed in 37 s of CPU
time. The harness has about 900 flops after the unused logic is removed, and
about 1,500 at 8 sets of 8 ways. Before
the invariants were written, ``abc pdr`` on the same harness without them,
on the cache before the touch walks were made per site, was stopped
undecided after 6 minutes in frame 15.

The invariants are inductive only together, and none of them has a
counterpart in the unit testbench yet. The reduced proofs do not cover the
set index skew at full width or more than 32 lines per context (16 in
``prove``).

**Planted faults.** To show that the properties can fail, the faults of the
following table were applied to scratch copies of the RTL, which were never
committed, and run with the reduced harness.

===========================================  ======================  ========================
Fault                                        Run                     Result
===========================================  ======================  ========================
an invalidate no longer clears the           bounded, 24 cycles      a_gone_requests fails at
requester bits of its contexts                                       step 7
(``saw_tc_mshr``)
an invalidate no longer moves the queued     bounded, 24 cycles      a_gone_requests fails at
entries of its contexts to the error state                           step 11
(``saw_tc_order``)
a site invalidate clears the lines of the    bounded, 24 cycles      a_gone_lines fails at
other site (``saw_tc_repl``)                                         step 15
an install skips its duplicate check         bounded, 20 cycles,     a_unique_tag fails at
(``saw_tc_lookup``) and a miss never merges  one line of one         step 19
(``saw_tc_mshr``)                            context
an install skips its duplicate check alone   as above                passes
as above                                     ``prove`` task          step fails on
                                                                     a_unique_tag
===========================================  ======================  ========================

The bounded runs used a ``bmc`` task with ``abc bmc3`` added to the scratch
copy of the sby file. The runs of one line of one context also held the
address channel ready, the cancels and the running slot low and the
maintenance port idle, which shortens the trace of two fills of one line. The duplicate check at install is backed up by the
merge of a miss into the live register of its line, so the check alone
changes no trace that was found, which agrees with ``a_install_new`` of the
lookup. The induction does not close without the check, because no
invariant states that the line of a live miss register is absent from the
cache.

5.5 Properties in Simulation
----------------------------

Every property of the cache harnesses also runs as concurrent SVA in the
cache unit testbench, bound to ``saw_tc`` (``make test-unit-tc``). The
testbench counts the checks it makes and fails when a group was never
exercised. The counterparts are listed in the following table.

=====================  =====================  =================================
Harness property       Testbench assertion    Checked on
=====================  =====================  =================================
a_hit_equal,           a_hit_equal,           a set that since it was last
a_evict_equal,         a_evict_equal,         empty has held lines of one
a_victim_equal,        a_victim_equal,        context only and lost none to a
a_state_equal          a_state_equal          probe, against a plain LRU stack
                                              of that context
a_extra_bounded        a_extra_bounded        each lookup of the resumed
                                              context in the trace sections
                                              with a preemption
a_copy_consistent*     a_copy_consistent,     the set of every access and
                       a_owner_tag,           install
                       a_unique_tag
a_stack*, a_order*,    a_stack, a_order,      the set of every access until
a_prefix*, a_touched,  a_prefix, a_touched,   an invalidate, for every context,
a_gap, a_lemma         a_gap_preempt,         against a copy fed with the
                       a_gap_after, a_lemma,  cache's own hits and installs
                       a_same_before          that skips the preempting
                                              context and equals the cache
                                              before a preemption
a_one_owner            a_one_owner            the set of every change and
                                              every set after a flash,
                                              against a model of valid bits
                                              and installers
a_hit_own              a_hit_own              every hit
a_unique_tag,          a_unique_tag,          every install
a_owner_site           a_owner_tag
a_flushed_clean,       a_gone_lines           every cycle, per context
a_gone_lines
a_gone_requests,       a_gone_requests,       every cycle
a_gone_queued,         a_gone_queued,
a_gone_touch,          a_gone_touch,
a_gone_pipeline,       a_gone_pipeline,
a_slot_range,          a_slot_range,
a_fill_state           a_fill_state
=====================  =====================  =================================

The testbench keeps the stacks of the preemption harness for every context
of every set, in the cache and in its copy, and checks them for every context.
It keeps no links, so its ``a_prefix`` compares the two stacks position by
position, which is the statement of ``a_prefix`` and ``a_prefix_back``
together, and its ``a_lemma`` compares the positions of a hit in the two
stacks.

``a_addr_range`` and ``a_tag_sets`` of the whole-cache harness state that the
harness keeps to its reduced address space, and have no counterpart in the
full-size testbench. The testbench form of ``a_fill_state`` checks the
pending address phase only, because the burst part relates the cache to the
harness's own memory model.

6. Correlator Slots
===================

A pulse is suspended only when a real-time pulse preempts a background pulse
at a lag-group boundary, and the correlator has one suspended slot. A second
preemption while that slot is taken would have to displace a pulse, and the
sequencer has no path for that, because a background pulse never runs while
another is suspended. The next slot is chosen over the suspended one only
when it holds a real-time pulse, and a running real-time pulse is never
preempted. ``saw_fv_xcor_slot`` instantiates ``saw_xcor_seq`` alone with every
input free, the dispatched pulse, abandons, withdraws, coarse peaks and the
readiness of windows and reference beats included, and asserts that the
preemption condition of the sequencer (``preempt``) is never true while the
suspended slot is held (``suspended_valid_r``). No assumption is made beyond
reset, so the result holds whatever the scheduler and job table do. PDR
proves it in the small, default and large builds, in under 1 s of CPU time
each (``make formal-xcor_slot.small``, ``.default`` and ``.large``). The
same condition is the assertion ``a_no_displace`` of the RTL, with
``a_suspended_under_rt`` as its invariant. The harness fails, as it must, at
step 23 of the default build when a scratch copy of the sequencer lets a
background pulse in the next slot run ahead of the suspended pulse.

7. Round-Robin Arbiter
======================

``saw_fv_rr_arb`` checks ``saw_rr_arb`` against the definition of its grant.
The harness keeps the last winner itself, from the grant index and the
advance input, and asserts that a grant is given exactly when a request is
present, that it is one-hot and names a requester, and that no requester lies
strictly between the last winner and the grant in cyclic order. PDR proves
it for 4, 16 and 32 requesters with free requests and advances.

8. Limits
=========

The proofs do not cover the items below.

- Stalls, switch cycles, preemption at a group end and the recomputed work
  of preempted pulses, which the correlator model of the scheduler proofs
  leaves out (section 4.1). Its group ends only restart the hold count. With
  them a site is charged more than the nominal work of its pulses.
- Sites whose credit is smaller than one exhaustive pulse (section 4.1).
- The wait bound and the debt limit with real-time borrowing in builds with
  more than two sites, with more than one context per site, or with a Q
  above 16, and with preemption (section 4.4).
- The skewed set index of the cache in the one-set replacement proofs, which
  take it as given (section 5.1).
- Window buffers of more than 8 segments beyond the depth of 7 cycles of
  ``seg_refs.bmc`` (section 3.4).
- The preemption bound with other contexts accessing during or after the
  preemption, or with invalidates, and for more than one preemption in a row
  (section 5.3). The unit testbench checks random traces with preemptions.
- The whole cache beyond 16 cycles, for example a second fill of a line whose
  first fill was dropped by a purge (section 5.4).
