=======================================
Sawyer-UWB Microarchitecture
=======================================

1. Unit Structure
=================

The block is split into the units of the following table. Every unit is one
clock domain (``i_clk``) with a synchronous active-low reset (``i_rst_n``).
Types named here are defined in ``saw_pkg``.

=========  =========  ==========================================================
Unit       Instances  Function
=========  =========  ==========================================================
saw_cap    NUM_PORTS  stream ingress, energy trigger, timestamp, window staging
saw_seg    1          window buffer, free list, reserve and quota, references
saw_xcor   1          16 x 8 complex MAC array, window slots, lag-group sequencer
saw_frac   1          reference phase buffers, template addressing
saw_norm   1          energies, powers, peak and side-lobe search, divide, root
saw_stat   1          per-context statistics on the result path
saw_tc     1          template cache, Selfish-LRU replacement, MSHRs, AXI4 fills
saw_ctx    1          job table, window claims, records, watchdog
saw_sched  1          deficit round robin, dispatch, real-time preemption
saw_q      1          descriptor and completion rings on a 128-bit AXI4 master
saw_regs   1          AXI4-Lite register file, global and per-site windows
saw_fault  1          per-site error intake, abort and reset sequencers
=========  =========  ==========================================================

The job table and the template cache are built from submodules, each in its
own file, so that no module passes about 600 lines of logic. Their
submodules are listed in the following table. The parent keeps the glue
between them (for saw_ctx the context decodes, result matching, claim
answer, releases, abandons and error causes, for saw_tc the install pair,
the miss register shares and the site status).

===============  ==============  ==========  ===============================================
Submodule        Parent          Instances   Function
===============  ==============  ==========  ===============================================
saw_ctx_context  saw_ctx         NUM_CTX     job slot, claim FIFO, warm state, watchdog
saw_ctx_intake   saw_ctx         NUM_SITES   descriptor check, admission, ring reservations
saw_ctx_record   saw_ctx         1           side record arbiters, record queue reservations
saw_ctx_recq     saw_ctx_record  1           completion record queue with cycle stamp
saw_ctx_maint    saw_ctx         1           invalidate and touch arbiters, maintenance
                                             channel to saw_tc, touch done register
saw_tc_issue     saw_tc          1           read buffer, cancelled reads, replay and fetch
                                             pick, operation priority of the issue stage
saw_tc_order     saw_tc          TC_STREAMS  per-stream queue of deferred reads
saw_tc_lookup    saw_tc          1           tag, decision and data pipeline
saw_tc_repl      saw_tc_lookup   1           Selfish-LRU ages, owners and valid bits
saw_tc_mshr      saw_tc          1           miss registers and AXI4 fill master
saw_tc_maint     saw_tc          1           invalidates, per-site touch walks, purges
===============  ==============  ==========  ===============================================

2. Handshake Conventions
========================

A channel named ``x`` with ``_valid`` and ``_ready`` transfers when both are
high in the same cycle, and the payload is stable while valid is high and
ready is low. A channel with ``_valid`` only is a strobe, and the receiver
must take it in that cycle. Every strobe channel below states why the
receiver can always take it. All unit outputs are registered unless the
table says otherwise.

3. Unit Interfaces
==================

3.1 Capture to Window Buffer
----------------------------

Each capture port owns one allocation channel and one write channel into
saw_seg. The signals are listed in the following table (arrays are indexed
by port).

=====================  ===========  ======  ======================================
Signal (saw_seg side)  Type         Dir     Meaning
=====================  ===========  ======  ======================================
i_alloc_req[p]         logic        in      request a segment, held until ack
o_alloc_ack[p]         logic        out     answer strobe for the request
o_alloc_ok[p]          logic        out     segment granted (else refused)
o_alloc_seg[p]         seg_id_t     out     granted segment
i_wr_valid[p]          logic        in      row write request
o_wr_ready[p]          logic        out     write granted this cycle
i_wr[p]                seg_wr_t     in      kind, segment, row, data
=====================  ===========  ======  ======================================

A write of kind ``WR_DATA`` stores a sample row (rows 1 to W/8). A write of
kind ``WR_HEADER`` stores row 0 and commits the segment. A request of kind
``WR_CANCEL`` returns a segment that was allocated but will never be
committed, and stores nothing. The buffer grants at most one write per cycle,
round robin over the ports. A granted write waits in a write register until a
cycle without a loader read, and a second register takes one more write while
the first waits, so the grant depends on the requests and on registers of
saw_seg only, never on a loader read in the same cycle. A port is granted
whenever the second register is empty. A loader read of a row that still
waits in either register returns the written data.

3.1.1 Capture Buffer Depths
---------------------------

A beat stays in the history of saw_cap until the rows of its window have been
made from it. A row waits in the staging buffer until the port's write
register takes it, and a window holds an entry of the window table from its
trigger until its header or cancel is taken by that register. The depths are
derived for the closest windows that the drain rule protects (specification,
section 4.2). P ports are in use, each starting a window every
S = ceil(5P(R + 1)/4) cycles, where R = W/8, with PRE = W - 1 and the trigger
in lanes 0 to 6. The loader takes the L = S - P(R + 1) cycles of each spacing
that the rule leaves to it in one run, which starts in the first cycle in
which the window's first row could be written. After the run the other ports
are served first. The depths and bounds are listed in the following table.

=============  ============  ==========  ==================================================
Entry          Depth         Bound       Derivation
=============  ============  ==========  ==================================================
history        R + 4 beats   R + 2       the first row starts R beats before the trigger
                                         beat, which is held with the beat that arrives
                                         while the trigger is registered, rows are then
                                         made no slower than beats arrive, and the
                                         holdoff of at least W samples ends the rows of
                                         a window before the next window starts
staging        R + 4 rows    R - 1 - T   the first row leaves P + 2 cycles after the
                                         window starts, once the other ports' segment
                                         requests have been answered, and the others
                                         wait for the loader's run and then for one
                                         turn in P
window table   4 windows     2           the port gets R + 1 turns in each spacing, so a
                                         header leaves before the window after next
                                         starts
=============  ============  ==========  ==================================================

T is the number of the port's turns between the end of the loader's run and
the last row of the window, max(0, R - P - 2 - L) / P rounded down. In the
default build the bounds come to 10 beats, 7 rows and 2 windows with two or
four ports, and the staging bound to 5 rows with one port. The capture bench
(``make test-unit-cap`` and its small and mid builds) runs this case for one,
two and four ports, as many as its build has, and requires every high-water
mark to equal its bound and every window to be stored. Windows closer than S
can be dropped, as the specification allows, so no guarantee rests on the
margins above the bounds.

3.2 Window Buffer to Job Table
------------------------------

A commit is announced to saw_ctx, which answers with the number of jobs that
claim the window. Releases decrement the reference count. The signals are
listed in the following table.

=====================  ===========  ======  ======================================
Signal (saw_seg side)  Type         Dir     Meaning
=====================  ===========  ======  ======================================
o_commit_valid         logic        out     strobe, a segment was committed
o_commit               commit_t     out     owning site and segment
i_claim_valid          logic        in      strobe, answer to one commit
i_claim                claim_t      in      segment and reference count
i_release_valid        logic        in      strobe, one claim released
i_release_seg          seg_id_t     in      segment
i_site_flush[s]        logic        in      level, free every segment of site s
o_site_flushed[s]      logic        out     level, site s holds no segment
o_free_count           [8:0]        out     free segments
o_site_used[s]         [8:0]        out     segments held by site s
=====================  ===========  ======  ======================================

A segment between its commit and its claim answer is in state
``SEG_CLAIMING``. The answer may come in any later cycle, and answers may come
in any order because each names its segment. A count of zero frees the
segment. At most one commit and one claim answer occur per cycle, and one
free is taken per cycle. A release may meet a claim answer or a flush on the
same segment in one cycle, and the outcome is fixed: the claim answer is
applied first, then the release. A release of a segment in any state other
than ``SEG_COMMITTED`` with a count above zero is an assertion failure.

During a site flush, allocation for that site is refused, and every segment
owned by the site is freed at one per cycle, whatever its count. saw_fault
raises ``i_site_flush`` only after saw_ctx reports that the site's pulses have
left the window loader and the datapath, and saw_ctx drops its own claims for
the site without releasing them.

3.3 Window Loader
-----------------

saw_xcor reads window rows through the loader channel, which has absolute
priority on the buffer port. The signals are listed in the following table.

=====================  ===========  ======  ======================================
Signal (saw_seg side)  Type         Dir     Meaning
=====================  ===========  ======  ======================================
i_ld_valid             logic        in      strobe, read one row
i_ld                   seg_rd_t     in      segment and row
o_ld_data_valid        logic        out     strobe, SEG_RD_LAT cycles later
o_ld_data              row_t        out     row contents
=====================  ===========  ======  ======================================

3.4 Dispatch and Correlator Events
----------------------------------

saw_sched hands pulses to saw_xcor. The correlator reports, every cycle,
which context occupies it, so that the scheduler can charge the owning site.
The signals are listed in the following table.

=======================  ===========  ======  ======================================
Signal (saw_xcor side)   Type         Dir     Meaning
=======================  ===========  ======  ======================================
i_disp_valid             logic        in      pulse offered
o_disp_ready             logic        out     the next-pulse slot is free
i_disp                   pulse_t      in      context, segment, mode, limits,
                                                 template base and generation
i_abandon_valid          logic        in      strobe, drop every pulse of a context
i_abandon_ctx            ctx id       in      context to drop
i_withdraw_valid         logic        in      strobe, withdraw the next-slot pulse
i_withdraw_ctx           ctx id       in      of this context
o_occ_valid              logic        out     correlator occupied this cycle
o_occ_ctx                ctx id       out     context charged for this cycle
o_start_valid            logic        out     strobe, first MAC cycle of a pulse
o_start_ctx              ctx id       out     its context
o_end_valid              logic        out     strobe, last MAC cycle of a pulse
o_end_ctx                ctx id       out     its context
o_boundary               logic        out     strobe, a lag group has ended
o_slot_busy              [2:0]        out     running, next and suspended slots
o_withdrawn_valid        logic        out     strobe, the next-slot pulse was withdrawn
o_withdrawn_ctx          ctx id       out     its context
o_withdrawn_mode         mode_e       out     its mode
=======================  ===========  ======  ======================================

A pulse carries the template base and generation on which its context was
warm when saw_ctx offered it. saw_xcor keeps both in the pulse's slot until
the slot is released. saw_frac addresses every reference read of the pulse
from that base, and the begin token carries the generation into the result,
so a TMPL_BASE write after the dispatch changes neither. The window load of a
slot starts as soon as the slot is taken.

A pulse with ``rt`` set preempts a running pulse that has ``rt`` clear at the
next lag-group boundary, once its window and first phase are ready. The
preempted pulse moves to the suspended slot. At a pulse boundary the
correlator runs, in order of preference, a real-time pulse in the next slot,
the suspended pulse, then any pulse in the next slot. A suspended exhaustive
pulse resumes at the first lag group of the phase it was in, or of the next
phase when it was preempted after the last group of a phase, and a suspended
coarse-fine pulse restarts its coarse pass. The sequencer keeps the resume
phase in the slot, and saw_frac prefetches that phase as the switch target
while the real-time pulse runs, so the resumed pulse takes its first MAC cycle
in the cycle after the last MAC cycle of the real-time pulse. An exhaustive
pulse therefore recomputes at most three lag groups and a coarse-fine pulse
what it had run, and then runs exactly the rest of its work. The cycles it
recomputes are charged to its own context. ``make test-unit-xcor`` checks this
for exhaustive pulses preempted early, in mid-phase and in the last phase, and
for coarse-fine pulses preempted in the coarse pass, in the turnaround and in
the fine pass.

An abandon drops every pulse of its context held in a slot, including a pulse
dispatched in the same cycle. A pulse whose last group token has already left
the correlator is not affected and still produces its result, which saw_ctx
discards by its ticket when the job was aborted. The correlator switches in
the cycle of the abandon as it would without it. A dropped running pulse hands
over to the next live pulse at once, as at its last MAC cycle, and a pulse
boundary in that cycle passes over the next or suspended slot the abandon
drops, so an abandon never delays the pulse of another context.
``make test-unit-xcor`` abandons the running pulse in its last MAC cycle, and
an occupied next slot and a suspended slot in the last MAC cycle of another
site's pulse, and checks that the following pulse starts on the same cycle as
in the run without the abandon.

A withdraw drops the background pulse in the next slot alone. It is taken
one cycle after ``i_withdraw_valid``, from a register, when the next slot
still holds a background pulse of the named context and no abandon hits it.
It is refused in a cycle in which the running pulse may hand over to the
next slot, that is when no pulse runs, the running pulse is dropped or it
issues its last block, unless a suspended pulse takes the switch. The
refusal is decided from registers, so no array stall reaches the withdraw.
The slot is then released as for an abandon. saw_frac cancels its reads,
its window load is killed and the normalizer drops its staged begin token.
The running and suspended slots are left alone, and ``o_withdrawn_valid``
reports the withdraw one cycle later, with the context and the mode that the
released slot held. A pulse in the next slot has never
issued a MAC cycle, so it has occupied nothing and is charged nothing.
``make test-unit-xcor`` withdraws the next pulse of the running context,
and a coarse-then-fine pulse behind an exhaustive pulse of another context,
and checks the reported context and mode, the release, the cancel, the
running pulse run whole and the
withdrawn pulse run later with the reference result, and asks for a withdraw
in the last MAC cycle of the running pulse, which is refused. The proof
``xcor_slot`` leaves the withdraw inputs free, so ``a_no_displace`` is
proved with withdraws in every input sequence. The assertion
``a_withdraw_unstarted`` checks in simulation that only an unstarted
background pulse is withdrawn and never in the cycle in which the correlator
switches to it.

``o_occ_valid`` is high from the first MAC cycle of a pulse to its last,
including stall cycles and the switch cycles before its first MAC cycle.
Abandoned pulses produce no result. saw_ctx rewinds its dispatch pointer to
the oldest unfinished claim of the context, so an abandoned pulse is
dispatched again.

``o_slot_busy`` holds the running slot in bit 0, the next slot in bit 1 and
the suspended slot in bit 2. A preemption always finds the suspended slot
free, because only a real-time pulse suspends another and the suspended pulse
resumes ahead of any background pulse, so a background pulse never runs while
one is suspended. The sequencer therefore has no path that displaces a
suspended pulse. The assertion ``a_no_displace`` checks in simulation that no
preemption is taken while the suspended slot is held, and the proof
``xcor_slot`` shows it for every input sequence. A reference beat that returns
with an error poisons its job through the cache, so saw_xcor carries no error
report of its own. The MAC events are aligned to the cycle in which
a block sits in the operand register. A group token follows the issue of its
last block by 5 cycles (``o_end_valid`` plus 4), and a begin token follows the
header row by one cycle. A freed slot is held for 6 cycles before reuse, so an
abandon never reaches groups of the previous pulse still in the array. From a
preemption point to the first MAC cycle of the preempting pulse takes one
cycle when its window and first phase are ready, and from dispatch to the
first MAC cycle of an idle correlator takes 9 cycles with a cache hit.

3.4.1 Job Table to Scheduler
----------------------------

saw_ctx offers each context's next pulse to saw_sched, which picks the pulse
to dispatch. The signals are listed in the following table.

=====================  ===========  ======  ======================================
Signal (saw_ctx side)  Type         Dir     Meaning
=====================  ===========  ======  ======================================
o_sched_ready[c]       logic        out     context c has a dispatchable pulse
o_sched_rt[c]          logic        out     its job runs as real-time
o_sched_last[c]        logic        out     it is the job's last pulse
o_sched_pulse[c]       pulse_t      out     the pulse, ticket = claim FIFO index
o_sched_job_end[c]     logic        out     strobe, the job of c has ended
i_pick_valid           logic        in      strobe, the offer of a context loads
i_pick_ctx             ctx id       in      that context
i_offer_valid          logic        in      strobe, the pulse is dispatched
i_offer_ctx            ctx id       in      its context
i_demote_valid         logic        in      strobe, the real-time job is demoted
i_demote_ctx           ctx id       in      its context
i_rewind_valid         logic        in      strobe, abandon the context's pulses
i_rewind_ctx           ctx id       in      and replay them from its oldest claim
i_withdrawn_valid      logic        in      strobe, the context's newest pulse was
i_withdrawn_ctx        ctx id       in      withdrawn unstarted from the correlator
o_abandon_valid        logic        out     strobe, drop every pulse of a context
o_abandon_ctx          ctx id       out     that context
o_abandon_final        logic        out     the abandon ends an aborted job
=====================  ===========  ======  ======================================

The offers of saw_ctx come from registers. A context keeps the fields of
its active job that an offer carries (mode, span, both thresholds, the
real-time flag and the pulse-record flag) in a copy written from the next
state of its two job slots, so that no offer passes through the select of
the active slot. Ring room and the site enables
reach ``o_sched_ready`` one cycle late, and the room is counted after the
reservations of the current cycle, so a late flag can only withhold a pulse
while room is being freed. Room in the record queue of saw_ctx (section 3.8)
is counted the same way. saw_sched masks an aborting site and the global
enable itself. The strobes ``o_rewind_valid`` and ``o_demote_valid`` of
saw_sched are registered and reach saw_ctx one cycle after the decision.

A context raises ``o_sched_ready`` only while it is warm (section 3.9), and
for a real-time job only once the touch issued at its acceptance has been
answered. saw_sched counts no turn, real-time wait or occupancy for a context
whose ready flag is low, so the cold state needs no signal of its own, and
``o_sched_rt`` keeps its meaning for pulses already in flight.
``o_sched_pulse[c]`` carries the base and generation of the touch that made
the context warm. Because the ready flag is a register, a pulse can still be
picked in the cycle in which a TMPL_BASE write first shows. That pulse runs
on the old template and counts as its user.

A rewind is carried to saw_xcor as an abandon. saw_ctx releases claims,
replays pulses or raises a site flush 72 cycles (DRAIN_MAX plus 8) after an
abandon, so every pulse of the context has left the datapath by then. A
background pulse in the next slot is evicted when a real-time pulse needs
the slot. When it is its context's only pulse in the correlator, it is
abandoned and replayed. When its context also owns the running or the
suspended pulse, an abandon would drop that pulse too, so saw_sched asks
saw_xcor to withdraw the next-slot pulse alone (``o_withdraw_valid``,
registered). saw_xcor reports the withdraw, and on that strobe saw_ctx steps
its dispatch pointer, dispatched count and pulse index of the context back
by one, so the window of the withdrawn pulse, the newest one dispatched, is
offered again with its ticket. The claim is kept, and so is the ring entry
reserved for its pulse record, so the pulse takes no second reservation when
it is dispatched again. saw_sched takes the pulse out of its flight count and
the nominal work of the reported mode out of the site's work dispatched and
not yet charged. The mode is not read from the context's offer, because the
offer names the pulse after the withdrawn one, and when the withdrawn pulse
is the last of its job, a job table may already offer the next job, which
can be in the other mode. saw_ctx keeps the active job in its offer until
that job ends, so in the block the two modes agree. A withdraw reported in a
cycle that also loads a pulse is refunded in that cycle, both from the
site's pending work and from the work that the assertion ``a_wait_bound``
counts against each waiting site. saw_sched keeps the context from the
pick for three cycles after the request, until the job table shows the step
back. A withdraw that saw_xcor refuses is asked
again once those cycles have passed, and none is asked while dispatch is
disabled. The withdraw needs no further correlator slot. A fourth slot that
admits the real-time pulse beside the background one would need a fourth
phase buffer in saw_frac and a fourth read stream in saw_tc, and the
background pulse would still have to give way before the real-time pulse
could run. A later real-time pulse therefore takes the next slot within a
few cycles and preempts at the first boundary after its load.
``make test-unit-sched`` measures this against the correlator model of the
bench, and ``make test-unit-ctx`` checks the step back, the window offered
again and the ring entry kept. The scheduler bench also withdraws the last
pulse of an exhaustive job ahead of a coarse-then-fine job of the same
context, and the reverse, from a job table that offers the next job as soon
as the last pulse is out, and withdraws a pulse in the cycle in which a
real-time pulse of another site is loaded. In those cases a ledger kept by
the bench from the port events, the visits shown by the turn register and
the rules of the specification, section 8.2, checks the pending work and
the deficit of every site in every cycle, and the work counted for the wait
bound of a backlogged site. A blocking real-time job is abandoned when the
waiting job has waited Q - 24 cycles with its pulse already in the correlator,
or Q - 64 cycles when it is not yet dispatched.

saw_ctx sends every abandon to saw_xcor and saw_sched from a register, one
cycle after its arbiter grants it. ``o_abandon_final`` is set when the granted
context is in its job-abort drain after a watchdog expiry or a poisoned fill,
because the pulses of an aborted job never run again. It is clear for a
rewind asked by saw_sched, whose pulses are replayed, and for the drain of a
site going down, whose pending work saw_sched clears as for an idle site
unless an earlier abort left the site owing. An
abort that arrives before the grant of a rewind moves the context to the
abort drain, so that abandon is final. A final abandon of a context with
pulses in flight sets the site's ``owed_r`` bit in saw_sched. While it is
set, the pending work is not cleared when the site's flight drops to zero,
and in every cycle without a pulse of the site in flight the pending work
and the deficit both go down by one, as for an occupied cycle (specification,
section 8.2). The bit clears when the pending work reaches zero. Charging the
whole pending work to the deficit at once was tried first and still left
site 3 of ``make test-top-default-abort_suspended_poison`` 360 cycles late,
because a visit that finds the deficit at or below zero adds a full credit,
where the same visit without the fault finds it positive and only caps it
while the pending work holds the site back. The bit and the pending work both come from registers, so no path from an input
to an output is added. ``make test-unit-sched`` aborts a job whose running
pulse is the only pulse of its site in the correlator, and one whose site
has a sibling pulse in the next slot, and its ledger checks the pending work
and the deficit in every cycle. The proof harness of the wait bound ties
``i_abandon_final`` low, so no proof covers the charge.

A context whose ready flag is low, because it is cold, waits for a window or
has no ring room, holds no turn and counts no wait. Its turn is given up in
the cycle after the flag drops and blocks no waiting job in that cycle, so
only its pulses already in flight can be abandoned for a waiter. Those pulses
were dispatched while the context was warm and run on the base they carry.

A running background pulse is rewound once a real-time job has waited behind it
for 32 cycles (``HOLD_MAX``) without a lag-group boundary, because a pulse
stalled on a fill reaches none. Every group end that saw_xcor reports on
``o_boundary`` restarts the count, and no rewind is raised in the cycle that
reports it. An unstalled pulse ends a group every ``GROUP_CYCLES`` and is
preempted at the first boundary after the real-time pulse has been loaded,
however long the dispatch, eviction and load take (about 32 cycles with a
128-sample window). The count continues when the waiter changes, so a job
that takes over after an abandon gets no fresh limit behind the same pulse. The 32 cycles, the
abandon and the 16-cycle switch fit in the Q of the latency bound. While
dispatch is disabled, only a real-time pulse already in the next slot runs
the count, no background pulse is evicted from the next slot, and the wait
of a real-time job stands still.

The room rule is evaluated for every context, so a real-time job that gave up
the turn while waiting for a window is checked when it wins the turn back. A
job that is ready but has no room and no pulse in flight is demoted.

Real-time occupancy leaves out the switch of each pulse. saw_sched keeps the
context of the previous occupied cycle and whether that cycle was a last MAC
cycle, so it sees a pulse enter after an idle cycle, after the end of the
pulse before it or in place of another context's pulse. From then until
``o_start_valid``, at most ``SWITCH_MAX`` cycles are not counted
(``switch_free``). They are still charged to the site. A suspended background
pulse that resumes raises no start strobe, so its cycles stay marked as
switch cycles, which has no effect because background pulses count no
occupancy. The counter and the three registers add about 10 flops.

When the turn advances, the search for the next site with background work
also marks the sites it steps over (``passed``). Each of them whose deficit is
negative gets its credit added, up to zero, in the same cycle as the visit of
the new turn. A site without background work is never visited, so this is the
only credit that a site whose only work is real-time receives.

saw_sched registers its selection one cycle before the pick, so ``i_pick_ctx``
comes straight from a register, and the registered ``o_sched_ready`` reaches
``i_pick_valid`` through one multiplexer and a few gates instead of the
round-robin searches. In the load cycle the registered pick is checked against
the current ready flags, the real-time turn and the credit of the turn site. A
pick that has gone stale is dropped, and the fresh selection loads one cycle
later. A background pick still loads when a real-time job has become ready in
the meantime, and that job then takes the next slot by eviction, so real-time
flags that change every cycle cannot hold background work off. A context that
becomes ready, or a waiter that takes the real-time turn after an abandon, is
therefore picked no earlier than the next cycle. Both abandon thresholds keep
their values, because that cycle fits in the Q - 64 margin, which covers the
abandon, the dispatch, the 9 cycles to the first MAC and the switch. The
registered rewind strobe adds one cycle to every abandon, which both margins
absorb. A context whose ready flag drops without a pick while another context
of its site stays ready delays its site by one cycle, and with it every site
that waits for the correlator (formal verification document, section 4.5).

3.5 Correlator to Reference Presenter and Cache
-----------------------------------------------

The interface between saw_xcor and saw_frac is internal to the datapath and
is described in the source of those units. saw_frac reads the template cache
through the channel of the following table.

=====================  ===========  ======  ======================================
Signal (saw_tc side)   Type         Dir     Meaning
=====================  ===========  ======  ======================================
i_rd_valid             logic        in      read one 32-byte beat
o_rd_ready             logic        out     request taken
i_rd                   tc_req_t     in      slot, epoch, context, beat address
o_rsp_valid            logic        out     strobe, one beat
o_rsp                  tc_rsp_t     out     slot, epoch, error, 256-bit data
i_run_valid            logic        in      a pulse runs
i_run_slot             slot_t       in      its slot
i_cancel[3]            logic        in      strobe, withdraw the reads of a slot
i_slot_base_valid[3]   logic        in      slot holds a dispatched pulse
i_slot_base[3]         line_addr_t  in      the template base of that pulse
=====================  ===========  ======  ======================================

Every read carries the slot of its pulse and the epoch of that slot, and its
response carries both back. Beats of one slot return in request order, and
beats of different slots may return in any order. A pulse keeps its slot from
dispatch to its end, so its reads stay in order when it moves from the next
slot to the running one, and a hit of the running pulse never waits behind a
miss of a prefetch. saw_frac takes every response in the cycle it is offered,
because it issues a request only when the phase buffer that will hold its beat
has room.

Reads of a slot other than the running one are prefetches. A prefetch miss
takes a miss register only while the running slot holds no register and has
no read queued, and only while prefetches hold fewer than two registers. A
prefetch miss that is held back waits in its slot's queue. The two-register
share follows the Sawyer-UWB Interface Specification, section 9.3. The wait
for the running slot is stricter, because a register taken by a prefetch
cannot be given back when the running pulse misses next. A register counts
as the prefetch's by the slot that took it, so it becomes the running
pulse's when that slot starts to run.

A read that finds no free register, or whose slot is held, waits in its slot
queue without one. The oldest such read of each slot is sent through the
lookup pipeline again as a fetch, which takes a free register or merges into
a live one and answers nothing, so the fills of a slot start as soon as
registers free and not one at a time as the in-order replay reaches them. A
fetch is offered only while a register is free to its slot, and the running
slot's fetch goes first. The replay of each queue still answers the reads of
its slot in request order.

When saw_xcor releases a slot, at the end of a pulse, an abandon or a
withdraw, saw_frac flips the slot's epoch, empties its routing queue for
the slot and raises ``i_cancel`` for that slot in the next cycle. saw_tc then
withdraws every read of the slot that has not passed its decision stage. The
slot's order queue is emptied, reads in the tag and decision stages do nothing,
and reads held in the input buffer or offered at the port in that cycle are
dropped without a lookup, because saw_frac issues no read of a released slot
before the cancel. A read that has passed the decision stage is still
answered, in the cycle after the cancel, with its old epoch, and saw_frac
drops every beat whose epoch is not the current one of its slot. A cancel
withdraws reads only. A fill already requested stays on the bus and is
installed for its context, so the replay of an abandoned pulse hits. A fill is
discarded only on a job abort, a site reset or a swap drop mark (section 3.9).

saw_xcor drives ``i_slot_base_valid`` and ``i_slot_base`` from its slot
table. A slot counts as a user of its base from the cycle after the dispatch
through the cycle of its release, so a pulse dispatched before a TMPL_BASE
write holds off the purge of the old base even before its first read, and
the purge can find no user left only after that pulse has ended or been
abandoned.

Assertions check both sides: saw_frac takes a live beat only against a read
still routed for its slot and sees stale beats only in the two cycles after
the release, and saw_tc answers every read at most once under the tag it was
issued with and answers a withdrawn read only in the cycle after its cancel.

3.6 Correlator to Normalizer
----------------------------

saw_xcor sends the normalizer four strobe channels in the order the work is
done. saw_norm takes every token in the cycle it is offered, because the
tokens of one lag group come at most once per W/8 cycles. The channels are
listed in the following table.

==================  ==============  =============================================
Signal (norm side)  Type            Meaning
==================  ==============  =============================================
i_begin_valid       norm_begin_t    a pulse in a slot, with header fields, before
                                    any of its other tokens
i_win_valid         norm_win_t      one window row for Ex, rows 1 to W/8 in order
i_ref_valid         norm_ref_t      one reference beat for Er of a phase
i_group_valid       norm_group_t    16 correlations of one lag group
i_abandon_valid     slot_t          discard the state of a slot
o_lc_valid          logic           coarse peak of a slot is known
o_lc_slot, o_lc     slot, lag_t     slot and coarse peak lag
==================  ==============  =============================================

Every token names one of the XCOR_SLOTS correlator slots of ``saw_pkg``,
which saw_xcor and its submodules also use. saw_norm keeps its pulse entries,
energies and running peaks for exactly that many slots, so slot number 3 has
no state, and the assertion ``a_slots_in_range`` checks that no token names
it. The elaboration stops with an error when ``slot_t`` is not exactly as
wide as the slot count needs.

Reference beats of a phase are sent the first time the phase is evaluated in
a pass, from ``first`` to ``last``. A phase restarted after a suspension is
sent again, and the normalizer overwrites its Er. The fine pass sends the
beats of phase 0 again. Group tokens of a phase come in lag order, the first
one flagged ``first_of_phase``. A group whose slot differs from the previous
group, or flagged ``first_of_phase``, discards any partial phase of that
slot.

The normalizer relies on the following timing of the sender. The last
reference beat of a phase arrives no later than one cycle after that phase's
last group token. The last window row arrives no later than ten cycles after
the pulse's last group token, and the begin token comes in an earlier cycle
than any other token of its pulse. Group tokens are at least four cycles
apart, including tokens that are later dropped. Beats of one slot and phase
are contiguous, and so are the rows of one pulse.

Within these limits the reference beats of a phase can come before, between or
after its group tokens, with the last beat up to one cycle after the phase's
last group token. The first beats of a pulse staged in a slot can arrive
before the last group token of the pulse still running in that slot, because
Er is kept per slot and phase, and the running pulse has no phase-0 record
left to make. Three orders are not allowed: beats of two phases or two slots
interleaved, a last beat more than one cycle after the phase's last group
token, and beats of a pulse before its begin token. The assertions
``a_energy_ready`` and ``a_energy_latency`` check that every phase record
reads a complete Er of its own pulse.

A pulse starts with a group token of pass ``PASS_MAIN``, phase 0, flagged
``first_of_phase``, at lag -32, in a slot holding a staged begin token. The
same token without a staged begin restarts the suspended pulse of that slot.
An abandon discards the staged pulse of the slot if there is one, otherwise
its open pulse, and has no effect once the pulse's last group token has been
taken. The coarse peak is suppressed only by an abandon that arrives within
five cycles of the last coarse group token.

The result of a pulse leaves ``o_res_valid`` exactly 37 cycles after its last
group token, and the coarse peak leaves ``o_lc_valid`` 7 cycles after the last
coarse group token.

3.7 Normalizer to Job Table
---------------------------

saw_norm emits one ``result_t`` per completed pulse on the strobe
``o_res_valid``. saw_stat passes it on unchanged exactly 2 cycles later, and
saw_ctx judges it in that cycle. A result that matches the head claim of its
context while the job runs or rewinds is taken: it advances the job's counts
and, if the job asks for them, writes a pulse record. A result that meets an
aborting job or a site that is down is dropped. For a taken result saw_ctx
releases the claim and forms the pulse record and, for the last pulse of a
job, the job record.

saw_ctx reports a take to saw_stat on ``o_res_count`` from a register, one
cycle after the judging cycle. saw_stat reads the context's statistics in the
judging cycle and writes the update at the end of the report cycle only if the
result was taken, so the statistics and the job records count the same
results. A register read issued two cycles after saw_ctx took a result returns
the updated value. A result that follows another of its context takes the
value being written, and only when that one was taken. saw_regs reads the
statistics through a port that answers one cycle after the request
(``i_rd_ctx``, ``i_rd_word`` from 0 for STAT_PULSES to 15 for STAT_HIST_7),
and clears a site's statistics while a site reset runs.

3.8 Job Table to Rings
----------------------

The channels between saw_ctx and saw_q are listed in the following table.

=====================  ===========  ======  ======================================
Signal (saw_q side)    Type         Dir     Meaning
=====================  ===========  ======  ======================================
o_desc_valid[s]        logic        out     a fetched descriptor of site s
i_desc_ready[s]        logic        in      taken
o_desc[s]              [255:0]      out     raw descriptor, word 0 in bits 31:0
i_cpl_valid            logic        in      a completion record
o_cpl_ready            logic        out     taken
i_cpl                  cpl_t        in      site and record (phase bit zero)
i_cpl_reserve[s]       [1:0]        in      ring entries reserved this cycle
o_cpl_credit[s]        [15:0]       out     free ring entries not yet reserved
o_site_err_valid       logic        out     strobe, a site-level ring error
o_site_err_site        site id      out     its site
o_site_err_code        [1:0]        out     1 descriptor fetch, 2 completion write
=====================  ===========  ======  ======================================

The descriptor offer comes straight from the fetch buffer of saw_q, so it
stays up in the first cycle of a site reset, and saw_ctx takes nothing from a
site in reset. The buffer clears at the edge that ends that cycle.

Every record consumes one reservation of its site. A site reserves one entry
for the job record when a job is accepted and one for each pulse record when
the pulse is dispatched, so saw_q never has to refuse a record for want of
ring space and a full ring never stalls the correlator.

saw_ctx draws each reservation against the credit of the cycle before, so
the credit of a site falls only by the site's own reservations while its
ring registers hold. A completion write error stops the writes of the site
at once and its later records are dropped, but its credit is kept until the
abort starts, which saw_ctx sees as ``i_site_down``. The credit and the
reservations of saw_ctx are both cleared at the edge that ends the first
cycle of the abort. A descriptor read error stops the reads of the site and
leaves the credit alone.

Records leave saw_ctx through a 12-entry record queue shared by all sites,
because saw_norm cannot be held and a result may push a pulse record and a
job record in the same cycle. Queue entries are reserved at dispatch in the
same way as ring entries. A dispatched pulse holds one entry for its pulse
record (if the job asks for pulse records) and one for the job record if it
is the last pulse of its job, until its result arrives or its context drains.
``o_sched_ready`` of a context is held low while the queue has fewer free
entries than the context's next pulse needs, so a stalled write channel
pauses dispatch instead of losing a record. The free count is registered and
reduced by the previous cycle's dispatch and side record, so it is never above
the true room and adds no path from an input of saw_ctx to the scheduler. Job
records of aborts and BAD_DESCRIPTOR records take an entry only in a cycle
without a result and when an entry is free that no dispatched pulse holds.
The depth of 12 keeps the reservations from holding back a pulse while the
write channel is not stalled, and keeps the queue under the 4,096-bit limit
of the synthesis flow for memories built from flip-flops. A probe on an
instrumented copy counted no context held back in 14 default-build runs
(one_port, four_ports, throughput, isolation, fair4_skewed, rt_sites, rt_admit,
rt_evict, dispatch_rt_wait, the three preempt runs, ring_full and
site_cpl_error), with at most 7 entries queued or reserved at once. With 8 entries the
real-time pulses of rt_sites were held back for 132 context-cycles with the
queue empty. No standing test checks this.

3.9 Template Cache Maintenance
------------------------------

saw_ctx issues maintenance operations to saw_tc, and saw_regs announces
template swaps. The signals are listed in the following table.

=====================  ===========  ======  ======================================
Signal (saw_tc side)   Type         Dir     Meaning
=====================  ===========  ======  ======================================
i_maint_valid          logic        in      operation offered
o_maint_ready          logic        out     taken
i_maint                tc_maint_t   in      invalidate context, invalidate site,
                                            touch a template, purge one
                                            context's copy of a template
i_swap_valid           logic        in      strobe, TMPL_BASE of a context written
i_swap_ctx             ctx id       in      the context
i_swap_old_base        line_addr_t  in      base before the write
o_swap_pending[c]      logic        out     SWAP_PENDING of each context
o_poison_valid         logic        out     strobe, an errored fill
o_poison_ctx[c]        logic        out     the context whose miss it served
o_site_clean[s]        logic        out     no valid line or MSHR bit of site s
o_touch_done_valid     logic        out     strobe, a touch has ended
o_touch_done           struct       out     ``tc_touch_done_t``: context, generation,
                                            ``full`` when every line was answered
=====================  ===========  ======  ======================================

A touch operation carries the context, site, base and generation that it
latches. saw_tc walks at most one touch per site at a time, and saw_ctx
offers a touch of a site only when no earlier touch of that site is still
open, so a touch never waits in the maintenance channel behind another site's
walk. A touch leaves the holding register in the cycle after it is taken,
and an assertion flags a touch of a site whose walk is still busy. Every
touch that saw_tc takes ends with exactly one ``o_touch_done_valid``:
``full`` set when every line has been hit, installed or answered with an
error, and clear when a TMPL_BASE write, an invalidate of its context or of
its site, or a poisoned fill of its context ended it early. saw_ctx makes the
context warm only on ``full`` with the generation still current, and takes
the strobe in any cycle.

Each walk issues the lines of its template in order and keeps up to four of
them in the lookup pipeline or its retry queue. The issue stage takes a touch
line only in a cycle with no correlator read and no purge probe offered, and
the walks take turns line by line. A line that hits is done. A line that
misses merges into a register of its context for the same line, or takes a
free register within the shares of the following table, or else waits in its
site's retry queue. Registers carry the class of the request that took them,
so a touch merged into a read's register does not count as a touch register
and a read merged into a touch's register does.

=====================  ============================  ============================
Correlator             Touch registers               Touch and prefetch registers
=====================  ============================  ============================
a pulse runs           at most 1                     at most 2
empty                  up to 4                       up to 4
=====================  ============================  ============================

A touch line takes a register only while no read that could take one waits,
and while a pulse runs only while its slot holds no register and has no read
queued, which is the rule of the prefetches. A register that touches can take
goes to the sites whose lines wait, in round-robin order. Only the line of
the site whose turn it is goes back through the lookup, one at a time, and a
first miss takes a register only while no line waits, so no site gets a
second register ahead of one that waits. The turn passes on once the line
has been served.

A walk ends full once every line has been issued and its retry queue, its
lines in the pipeline and its fills have all drained. An error fill that the
walk waits for counts its line as answered, and the poison strobe reports
the context. A walk ends early, with ``full`` clear, on a TMPL_BASE write of
its context, on an invalidate of its context or site, on an error fill of
its context that it does not wait for, and when a purge drops one of its own
fills. A TMPL_BASE write also marks the walk's fills to be dropped, and every
early end but the invalidate aborts the walk's lines still in the lookup
pipeline, so nothing of the old base is requested or installed after the
write. The purge then follows. A touch taken while its context's purge is
pending waits in its walk until the purge ends, and a touch whose generation
is not the context's current one ends at once. A touch counts as a user of
its base for the purge while it walks. Walks that end in one cycle report one
per cycle, in round-robin order, and a walk is free again in the cycle its
strobe is raised.

saw_ctx keeps a warm flag for each context, with the base and generation of
the touch that set it. The events that change the flag are listed in the
following table. A cold event wins over a done report of the same cycle, and
a done report warms the context only if no cold event came between the grant
of its touch and the report.

==========================================  ========  ===============================
Event                                       Flag      Cycle
==========================================  ========  ===============================
global reset                                cold      reset
new generation in ``i_ctx_cfg[c].gen``      cold      the first cycle it shows
``i_poison_valid`` for the context          cold      the cycle of the strobe
``i_site_down`` of the site                 cold      every cycle it is high
full done report of the current generation  warm      the cycle after the strobe
watchdog expiry or bad descriptor           kept      none
==========================================  ========  ===============================

A context requests a touch while its active job runs and either the context
is cold or one of its jobs is a real-time job that no touch has covered yet.
A touch covers the real-time jobs that were waiting for one when it was
granted. The request waits while the context's own invalidate has not been
granted, so the touch that follows a poisoned fill never overtakes the
invalidate of its lines. Each site has a round-robin arbiter over its
requesting contexts, masked while one of them holds an open touch, and a
second round-robin arbiter over the sites loads the maintenance register,
after site and context invalidates. A touch is open from its grant to its
done report. A winner whose site goes down or whose context is poisoned in
the grant cycle is held back for that cycle. The done report enters through
a register, so a strobe in cycle t makes the context warm in cycle t + 1 and
raises ``o_sched_ready`` in cycle t + 2.

A job is stamped ready, for READY_CYCLE, in the first cycle in which it holds
a claimed window, its context is warm and its acceptance touch, for a
real-time job, has been answered. An aborting job keeps the stamp it has. The
watchdog counts only warm cycles of a running job, so it expires in its
WATCHDOG x 1,024-th warm cycle, and ``o_err_timeout`` follows two cycles
later. An expiry aborts the job without an invalidate, and only a poisoned
fill issues TCM_INVAL_CTX.

Every operation acts on the lines of one context, or of every context of one
site, and never on another context's copy. An invalidate clears the valid bits
of its context or site in the cycle it is taken, together with the requester
bits of their miss registers. A touch reads every line of the template as
accesses of the named context, so misses fill that context's own copy. A swap
and a purge request mark the context's misses on the old template to be
dropped and probe each of its lines at the context's own set index.

Inside saw_tc, a lookup takes four stages. The first forms the set index
``set(A, c)`` of specification section 9.1 from the line address and the
requesting context, with one level of XOR, and reads the tag RAMs. The second
compares each way's tag entry, which holds the line's upper address bits and
its owning context, with the request. The third takes the hit, miss or install
decision against the valid, owner and age flops of the set, allocates or
merges a miss register and starts the data read. The fourth returns the beat.
A miss register holds one line of one context, so a request matches a register
only on both. The set index travels with the operation, so no later stage
recomputes it.

The issue stage (saw_tc_issue) sends one operation into the lookup each
cycle, the first that applies in the order of the following table. A new read
is the read at the head of the two-entry input buffer, which holds the reads
of every slot in the order saw_frac sent them.

=====  ===================================================================
Order  Operation
=====  ===================================================================
1      second and third cycle of an install already started
2      replay of the running slot
3      new read, while neither the running slot nor the read's own slot
       has a read queued, or a purge probe in its turn with such reads
4      install of a completed fill
5      replay of another slot, round robin over the slots
6      register fetch, the running slot first
7      new read or purge probe, taking turns
8      touch line, in a cycle that offers no new read and no probe
=====  ===================================================================

An install takes three cycles of the issue stage. A read issued in its
second cycle would meet the write of the line's upper half in the data
array, and one issued in its third would meet its tag write. A running pulse
whose lines are resident has no read queued, so its reads go ahead of the
installs, replays and fetches of other slots. An install starts only in a
cycle without such a read and then holds the next two, so a pulse that reads
every cycle, as a fine pass does, leaves completed fills in their miss
registers until it pauses, and loses at most two cycles to an install that
starts in a one-cycle or two-cycle pause. A read of another slot at the head
of the buffer takes the same turn when its own slot has no read queued,
because it would otherwise hold back the running slot's reads behind it. A
purge probe alternates with these reads, so a purge costs a running pulse
one cycle per probe and is never starved.

A fill that waits for its install keeps its four beats in its miss register,
so RREADY stays high and the template master never back-pressures the read
data channel. Waiting installs cannot deadlock the running pulse. Once one of
its reads misses, it has a read queued and its new reads lose their turn, so
the completed fills install in the order of their register index, its own
among them. Its replays go ahead of installs, but there are no more of them
than reads in its queue, and each one either answers its read or sends it
back to wait for a register or a fill. Other slots lose only the cycles in
which the running slot reads or replays. Their reads keep their per-slot
order, because the order queue of each slot is replayed in order and a new
read of a slot with a read queued is pushed behind it. Touches wait as
before for cycles in which no read is offered.

3.10 Register Outputs
---------------------

saw_regs drives configuration as flops and takes status back as flops. Each
unit reads only the fields it needs. The configuration types are
``ctx_cfg_t`` (per context) and ``cap_cfg_t`` (per port), plus the global
enable, weights, reserves, quotas, site enables and site reset requests, and
the free-running cycle counter ``o_cycle``.

3.11 Site Containment
---------------------

saw_fault holds one sequencer per site and is the only unit that decides when
a site is aborted, flushed, restored or halted. The other units carry out the
actions and report when they are quiet. The signals are listed in the
following table (arrays are indexed by site).

========================  ===========  ======  ==========================================
Signal (saw_fault side)   Type         Dir     Meaning
========================  ===========  ======  ==========================================
i_reset_req[s]            logic        in      strobe, SITE_CTRL.RESET written
i_restart_req[s]          logic        in      strobe, ENABLE written to 1 outside a reset
i_err_timeout[s]          logic        in      strobe, a job of s timed out
i_err_poison[s]           logic        in      strobe, a job of s was poisoned
i_err_bad_desc[s]         logic        in      strobe, a bad descriptor of s
i_ring_err_valid          logic        in      strobe, ring error from saw_q
i_ring_err_site           site id      in      its site
i_ring_err_code           [1:0]        in      bit 0 descriptor read, bit 1 completion write
i_seg_refused[p]          logic        in      strobe, an allocation of port p refused
i_claim_overrun[s]        logic        in      strobe, a claim FIFO of s was full
i_ctx_quiet[s]            logic        in      every context of s is down and drained
i_seg_flushed[s]          logic        in      s holds no segment
i_tc_clean[s]             logic        in      no line or miss bit of s
i_q_quiet[s]              logic        in      no ring transfer of s outstanding
o_site_abort[s]           logic        out     IN_RESET, level
o_site_down[s]            logic        out     s is not running (abort or halted)
o_site_keep[s]            logic        out     the abort keeps the registers
o_seg_flush[s]            logic        out     level to saw_seg ``i_site_flush``
o_tc_inval_req[s]         logic        out     request a site invalidate from saw_ctx
i_tc_inval_grant[s]       logic        in      the invalidate was loaded
i_tc_inval_done[s]        logic        in      the invalidate was taken by saw_tc
o_stat_clear[s]           logic        out     level to saw_stat, reset without keep
o_halted[s]               logic        out     SITE_STATUS.HALTED
o_halt[s]                 logic        out     strobe, clear ENABLE (unregistered)
o_restore[s]              logic        out     strobe, restore the site registers
                                               (unregistered)
o_err_set[s]              [4:0]        out     ERR_CAUSE set strobes
========================  ===========  ======  ==========================================

The states of a sequencer are listed in the following table.

======  ==========================================================================
State   Action and exit
======  ==========================================================================
RUN     normal operation, a reset request or a ring error moves to ABORT
ABORT   jobs dropped without records, capture held, results discarded, moves to
        FLUSH once saw_ctx reports the site drained
FLUSH   segments freed, site invalidate issued, ring transfers completed without
        effect, moves to CLEAN once every quiet report is seen
CLEAN   every quiet report seen again, moves to RUN with a restore (site reset)
        or to HALTED (site error), and back to FLUSH if a report drops
HALTED  site down and flushed, ENABLE written to 1 moves to RUN, RESET to ABORT
======  ==========================================================================

The quiet reports are registered, and each wait in ABORT and FLUSH begins
with four cycles in which no report is trusted. The timing of each state is
given in the following table, where cycle 0 is the first cycle in the state.

======  ==========================================  ==========================================
State   Entered                                     Left at the end of
======  ==========================================  ==========================================
ABORT   at the edge that takes a reset request in   the first cycle from 4 on that follows a
        RUN or HALTED, or at the edge after         cycle with ``i_ctx_quiet`` set, so ABORT
        ERR_CAUSE is set by a ring error in RUN     lasts at least five cycles
FLUSH   from ABORT, ``o_tc_inval_req`` is raised    the first cycle from 4 on, counted again
        in cycle 0                                  from the cycle after ``i_tc_inval_done``,
                                                    with the invalidate taken and every quiet
                                                    report set in the cycle before
CLEAN   from FLUSH                                  the first cycle without a reset request
                                                    that follows a cycle with every quiet
                                                    report set
HALTED  from CLEAN                                  the cycle of a RESET or ENABLE write
======  ==========================================  ==========================================

A report from before the action can therefore never end a wait, provided that
saw_tc shows a site invalidate in ``o_site_clean`` within three cycles of
taking it, and that saw_ctx stops reporting a site drained within two cycles
of the site coming back up. The error
causes are registered once, so ERR_CAUSE is set two cycles after the strobe of
the reporting unit, and a ring error starts the abort one cycle after that.
``o_halt`` and ``o_restore`` are decided in CLEAN from the current reset
request, which suppresses them for one cycle, so the registers change in the
same cycle IN_RESET falls. The path is left unregistered because it is short.
saw_regs decodes a SITE_CTRL write without its error checks, because that
register is never refused, so ``o_reset_req`` comes from its own registers,
and the path from them through saw_fault to the site registers is within the
port budgets of both units (section 3.12). A site reset with pulses in the
datapath takes about 100 cycles, set by the 72-cycle drain of saw_ctx (96
cycles in ``make test-top-default-site_reset``).

Device faults (a refused allocation, a full claim FIFO) are taken only to
check that they never move a sequencer. Every action on a site follows from
that site's own state, and saw_fault, saw_seg, saw_tc, saw_q and saw_ctx each
assert that an abort of one site never frees, invalidates, completes or drops
anything of another.

3.12 Combinational Paths
------------------------

A path from an input to an output of one unit, without a register between
them, starts at a register of a neighbour and runs on into the logic of
another neighbour, or of the same one. The port budgets of the implementation
document (section 2) leave such a path 1,616 ps within the unit, the clock
period less the setup uncertainty and both port delays. It is allowed only
where it is listed below. The paths that are allowed are listed in the
following table, where every input of a row may reach every output of the
row.
``make comb-paths`` lists the combinational input-to-output paths of every
unit of the default build with Yosys, through array reads as well, and fails
on any path that the table does not allow and on any allowed path that is
gone.

=========  ========================  ========================  ======  ==========================================
Unit       Outputs                   Inputs                    Budget  Reason
=========  ========================  ========================  ======  ==========================================
saw_cap    o_tready                  i_rst_n, i_site_rst       1,616   held low in reset and from the first
                                                                       cycle of a site reset or abort, which
                                                                       saw_fault decodes from its sequencer
                                                                       register, so at the top level the
                                                                       path runs from that register to the
                                                                       TREADY port
saw_ctx    o_desc_ready              i_desc, i_desc_valid,     1,616   the take of a descriptor is decided in the
                                     i_site_down, i_site_rst           cycle of the offer, from its check and the
                                                                       slot of its context
saw_ctx    o_site_inval_grant        i_site_inval_req,         1,616   reports the maintenance handshake of the
                                     i_maint_ready                     cycle to saw_fault, which registers it
saw_ctx    o_site_inval_done         i_maint_ready             1,616   as above
saw_fault  o_halt, o_restore         i_reset_req               1,616   taken at the edge that ends CLEAN and
                                                                       suppressed by a reset request in that
                                                                       cycle, which comes from registers of
                                                                       saw_regs only (section 3.11)
saw_frac   o_rd_valid                i_rst_n                   1,616   held low in reset
saw_frac   o_switch_ready            i_target_phase,           616     chain with saw_xcor o_frac_switch_*
                                     i_target_slot,
                                     i_target_valid
saw_frac   o_beat, o_beat_full       i_beat_index              616     chain with saw_xcor o_frac_stop
saw_norm   o_res_valid, o_lc_valid   i_rst_n                   1,616   held low from the first reset cycle
saw_q      o_mq_awvalid,             i_rst_n                   1,616   held low in reset
           o_mq_wvalid,
           o_mq_bready,
           o_mq_arvalid,
           o_mq_rready
saw_regs   o_restart_req             i_site_abort              1,616   an ENABLE write restarts a site only
                                                                       outside a reset, and saw_fault
                                                                       registers the request
saw_regs   o_axil_awready,           i_rst_n                   1,616   held low in reset
           o_axil_wready,
           o_axil_bvalid,
           o_axil_arready,
           o_axil_rvalid
saw_sched  o_pick_valid              i_ready, i_rt, i_pulse,   1,616   the registered pick is checked against
                                     i_disp_ready,                     the offers of the load cycle
                                     i_site_rst,
                                     i_global_enable
saw_seg    o_wr_ready                i_wr_valid                1,616   round-robin grant over the requests
saw_tc     o_arvalid, o_rready       i_rst_n                   1,616   held low in reset
saw_xcor   o_frac_advance,           i_frac_switch_ready,      1,000   chains through saw_frac (implementation,
           o_frac_stop,              i_frac_beat_full,                 section 5.2)
           o_frac_switch_phase,      i_abandon_ctx,
           o_frac_switch_slot        i_abandon_valid
saw_xcor   o_frac_slot_release       i_frac_beat_full,         1,000   as above
                                     i_abandon_ctx,
                                     i_abandon_valid
saw_xcor   o_frac_switch_valid       i_frac_switch_ready,      1,000   as above, and held low in reset
                                     i_frac_beat_full,
                                     i_abandon_ctx,
                                     i_abandon_valid, i_rst_n
saw_xcor   o_frac_issue_valid        i_frac_beat_full,         1,000   as above
                                     i_abandon_ctx,
                                     i_abandon_valid, i_rst_n
saw_xcor   o_frac_target_valid,      i_rst_n                   1,616   held low in reset
           o_norm_abandon_valid,
           o_group_valid,
           o_ref_valid,
           o_win_valid,
           o_begin_valid,
           o_ld_valid,
           o_withdrawn_valid,
           o_boundary, o_end_valid,
           o_start_valid,
           o_occ_valid
=========  ========================  ========================  ======  ==========================================

A chain is formed where ``saw_top`` connects the output of one allowed path
to the input of an allowed path of another unit, so that one path crosses
two unit boundaries. Chains are not covered by the synthesis of either unit,
and the two budgets of a chain share the 1,616 ps. ``make comb-paths`` joins
the paths of the units through the nets of ``saw_top`` and fails on a chain
that is not listed in the following table and on a listed chain that is gone.
Every allowed path, and so every chain, is timed from register to register
across the joined netlists by ``make chain-timing`` (implementation document,
section 5.2).

=========  ===================  =========  ===================  ====================================
First      Output               Second     Input                Reason
=========  ===================  =========  ===================  ====================================
saw_frac   o_beat_full          saw_xcor   i_frac_beat_full     the array stalls in the cycle a beat
                                                                is missing
saw_frac   o_switch_ready       saw_xcor   i_frac_switch_ready  the switch is taken in the cycle the
                                                                target phase is ready
saw_xcor   o_frac_target_valid  saw_frac   i_target_valid       from ``i_rst_n`` only, and false,
                                                                because the strobe stays low in the
                                                                first cycle after reset, and every
                                                                control register at the far end
                                                                takes its reset value when the
                                                                reset is asserted
=========  ===================  =========  ===================  ====================================
