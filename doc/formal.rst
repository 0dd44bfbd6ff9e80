=======================================
Sawyer-UWB Formal Verification
=======================================

1. Proofs
=========

The proof obligations of the block are checked with SymbiYosys on small
builds. Each proof is a harness in ``formal/<proof>/`` that instantiates one
unit, models the units around it, and states the obligation as immediate
assertions, which is the form Yosys accepts through ``read_slang``. The full
concurrent SVA of each unit stays in its RTL and runs in simulation. The build
is chosen with the ``SAW_NUM_PORTS``, ``SAW_NUM_CTX``, ``SAW_WIN_LEN`` and
``SAW_NUM_PHASES`` macros, and every harness is read with ``SYNTHESIS``
defined, so the RTL assertion blocks are left out.

The proofs are listed in the following table. A bounded proof checks every
trace from its start state up to its depth in cycles. An unbounded proof holds
in every reachable state. The make target of a proof is ``formal-`` followed by
its name.

====================  =========  ===========================  =====================  ========  ============  ======
Proof                 Unit       Obligation                   Size                   Engine    Kind          Result
====================  =========  ===========================  =====================  ========  ============  ======
seg_refs.bmc          saw_seg    no free while referenced,    256 segments, 2 sites  abc bmc3  bounded, 7    pass
                                 no leak
sched_wait.sites2     saw_sched  backlogged-site wait bound   2 sites, 32-cycle      abc bmc3  bounded, 110  fails
                                                              pulses
sched_wait.steady2    saw_sched  wait bound, site backlogged  2 sites, 32-cycle      abc bmc3  bounded, 110  pass
                                 from reset                   pulses
sched_wait.steady3    saw_sched  as above                     3 sites, 16-cycle      abc bmc3  bounded, 100  pass
                                                              pulses
sched_wait.steady4    saw_sched  as above                     4 sites, 16-cycle      abc bmc3  bounded, 120  pass
                                                              pulses
tc_lru.prove          saw_tc     LRU equivalence without      1 set, 8 ways,         smtbmc    unbounded     pass
                                 preemption                   1 context, 16 lines    yices     k-induction
tc_preempt.shared     saw_tc     extra misses after a         1 set, 8 ways,         smtbmc    bounded, 5    fails
                                 preemption                   4 contexts, 32 lines   yices
tc_preempt.bmc        saw_tc     as above, no reuse of        1 set, 8 ways,         smtbmc    bounded, 5    pass
                                 another context's line       4 contexts, 32 lines   yices
tc_owner.prove        saw_tc     exclusive ownership,         2 sets, 8 ways,        abc pdr   unbounded     pass
                                 replacement state            4 contexts, 16 lines
tc_exclusive.bmc      saw_tc     exclusive ownership, whole   8 sets, 8 ways,        abc bmc3  bounded, 16   pass
                                 cache                        4 contexts, 4 MSHRs
tc_exclusive.cover    saw_tc     reachability of the          as above               smtbmc    cover, 16     pass
                                 ownership cases                                     yices
====================  =========  ===========================  =====================  ========  ============  ======

2. Running
==========

``make formal`` runs every proof of the table in parallel, one job per core,
prints one line per proof with its status and time, and fails when any proof
fails, errors or ends undecided. One proof runs alone with its own target, for
example ``make formal-tc_owner.prove``. Each proof leaves its SymbiYosys folder
and log in ``build/formal/``, and a failing proof leaves its counterexample as
``engine_0/trace.vcd`` in that folder. The proofs take about 23 minutes of CPU
time together, and the longest, ``seg_refs.bmc``, about 5 minutes. The two
failing proofs stay in the set until the specification or the design is
changed (sections 4.2 and 5.3).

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
the segment could be granted again. An unbounded proof by k-induction, with
invariants over every free-list entry, did not finish in 25 minutes.

4. Scheduler
============

4.1 Harness
-----------

``saw_fv_sched_wait`` drives ``saw_sched`` with a correlator model of one
next slot and one running pulse. A pulse occupies the correlator for exactly
its nominal work and starts in the cycle after the previous one ends, so
stalls and switch cycles are left out. Every context may become ready or idle
in any cycle, and every pulse may be exhaustive or coarse-then-fine. One site,
chosen freely during reset, is watched. It waits while one of its contexts is
ready and none of its pulses occupies the correlator, and ``a_wait_bound``
states that the wait never exceeds T_wait of the specification, section 8.4,
with B of zero.

The scheduler sees the window only through the pulse work, so the proofs use
short pulses to let a bounded proof pass the bound. The builds are listed in
the following table. Every weight is at least the one whose credit covers an
exhaustive pulse, for the reason given in section 4.2.

=============  =====  ====  ===  ========  ===========  =========  =======  =====
Proof          Sites  W     P    W_EXH     Modes        Weights    T_wait   Depth
=============  =====  ====  ===  ========  ===========  =========  =======  =====
sites2         2      16    4    32        both         4 to 6     at most  110
                                                                   80
steady2        2      16    4    32        both         4 to 6     at most  110
                                                                   80
steady3        3      16    2    16        exhaustive   2 to 3     at most  100
                                                                   80
steady4        4      16    2    16        exhaustive   2          96       120
=============  =====  ====  ===  ========  ===========  =========  =======  =====

4.2 Results
-----------

The bound fails in the general case (``sched_wait.sites2``). A site that runs
alone is visited again at every turn change and collects a credit each time,
so its deficit grows to about one credit and two pulses while its pulses fill
the running and next slots. A site that becomes backlogged then waits for all
of that work. The shortest counterexample has weights 4 and 4, so T_wait is 64
cycles. The following table traces it.

========  ===================================================================
Cycle     Event
========  ===================================================================
2 to 7    site 0 takes its credit and starts pulse A (7 to 38)
7 to 13   turn changes find site 1 idle, so site 0 is credited twice more and
          its deficit reaches 89 with 25 cycles pending
13        site 1 becomes backlogged
17, 40    site 0 still has a positive projected deficit and dispatches pulses
          B (39 to 70) and C (71 to 102)
76        site 1 is dispatched, to start at cycle 103
77        the wait of site 1 reaches 65, above T_wait
========  ===================================================================

The formula also fails when the credit of the waiting site is smaller than one
pulse, because the site then needs several visits to run one pulse. With
weights 1 and 1 and 32-cycle pulses the wait passes T_wait = 40 at cycle 58.

The steady proofs keep the watched site backlogged from reset on, so no other
site runs alone before it, and they check the bound with two, three and four
sites.

4.3 Real-Time Borrowing
-----------------------

The quantum Q is a constant of the package, 2,048 cycles, and the borrowing
term of T_wait is at least 2Q. No bounded proof reaches it, so the harness
runs background work only, and the wait bound with real-time borrowing is not
proved.

5. Template Cache
=================

5.1 Harnesses
-------------

The replacement proofs drive ``saw_tc_repl`` at its real size of 8 ways. All
accesses go to one set (two in ``tc_owner``), the other sets stay unused, and
the harness keeps the tag of each way in place of the tag RAM. A lookup hits
when a valid way holds the tag and site of the request, and a miss installs
the line at the victim. The build has two sites of two contexts each
(``SAW_NUM_PORTS=2``, ``SAW_NUM_CTX=4``).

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

``saw_fv_tc_preempt`` runs two copies of the set. Before the preemption both
see the same accesses, from context 0 or context 1 of the same site, so the
two contexts can share lines. During the preemption only the first copy sees
accesses, all from context 1. After it both copies see the same accesses, all
from context 0. The assertion ``a_extra_bounded`` states that the misses of
context 0 after the preemption in the first copy exceed those in the second by
no more than the number of distinct lines context 1 accessed during the
preemption, hits included. Instead of reset, a run starts from any consistent
state of two equal copies (ages a permutation, valid lines distinct and owned by
a context of their own site, lines of the other site included), so every cache
state is a preemption point within the depth of 5 cycles. A PDR proof from
reset did not finish in 25 minutes.

The bound fails when context 0 reuses a line that another context owns when
the preemption starts (``tc_preempt.shared``). The following table traces the
shortest case, which starts from a full set.

=======  ======================================================================
Step     Event
=======  ======================================================================
start    context 1 owns line 3, context 0 owns seven lines, line 11 oldest
1        context 1 preempts and accesses line 10, which evicts line 11
2        context 0 accesses line 11: a miss, one more than without the
         preemption, and its victim is the oldest line of another context,
         line 3
3        context 0 accesses line 3: a miss, where the run without the
         preemption hits, so the extra misses are 2 against 1 line accessed
=======  ======================================================================

``tc_preempt.bmc`` (``PRIVATE=1``) assumes that after the preemption context 0
accesses such a line only if context 1 accessed it during the preemption. This
keeps the sharing case of the specification, a line taken over by the
preempting context.

5.4 Exclusive Ownership
-----------------------

``saw_fv_tc_owner`` accesses two sets from all four contexts, with probes that
invalidate one line and flash invalidates by context or by site in any cycle.
It keeps its own model of the valid bit and owner of every line. The
properties are listed in the following table.

=================  ============================================================
Assertion          Statement
=================  ============================================================
a_one_owner        a valid line has one owner, its last accessor, which is a
                   context of the site in the line's tag
a_unique_tag       no two valid ways of a set hold the same tag and site
a_flushed_clean    from a flash invalidate of a site or context until its next
                   access, no valid line is owned by it, including a line
                   accessed in the cycle of the flash
=================  ============================================================

``saw_fv_tc_exclusive`` checks the same ownership through the whole of
``saw_tc``, with its lookup pipeline, miss registers, merges, touches, swaps
and purges. Reads use four tags in sets 0 to 7, and every template starts at
set 0. The RAM wrappers are cut points, the tag RAMs are modelled in the
harness with the wrapper's timing, and fills return with any response code.
Its properties are ``a_unique_tag``, ``a_owner_site``, ``a_gone_lines`` (no
valid line owned by a context or site from its flash until a read of it enters
the lookup or a touch of it is accepted) and ``a_gone_requests`` (no miss
register still requests for such a context).

6. Limits
=========

The proofs do not cover the items below.

- The wait bound with real-time borrowing, for the reason given in section 4.3.
- The wait bound of a site that becomes backlogged while another runs alone,
  which fails (section 4.2).
- The preemption bound when the preempted context reuses a line that another
  context owned at the preemption, which fails (section 5.3).
- Segments that come round the free list a second time in the bounded proof of
  the window buffer.
- The whole cache beyond 16 cycles, for example a second fill of a line whose
  first fill was dropped by a purge.
