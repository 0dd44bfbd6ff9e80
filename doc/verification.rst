=======================================
Sawyer-UWB Verification
=======================================

1. Method
=========

The block is verified against one transaction-level reference model in Python
with NumPy, written from the interface specification alone. The top-level
testbench drives every port of ``saw_top`` from generated stimulus and checks
each completion record, field by field, against the record that the model
predicts for the same window, template and configuration. Expected values
never come from the design.

A test is a generated scenario. The generator builds the sample streams, the
templates and the descriptors, runs the capture rules of the model over the
streams to find the windows the hardware must extract, measures every window
with the model and writes the expected records. The testbench reads these
files, plays the host, and compares. A second, independent check recomputes
rho, lag and phase of every dumped pulse record in float64.

2. Reference Model
==================

The model is ``dv/model/saw_model.py``. It contains the exact measurement, the
capture detector, the record and descriptor encodings, the register map, the
statistics block, the template cache replacement and the scheduling formulas.
Its parts are listed in the following table.

===========================  ====================================================
Part                         Content
===========================  ====================================================
``measure()``                C(l, p), Ex, Er_p and P exactly in int64, the peak
                             with its tie rule, the side lobe of both modes,
                             RHO2, RHO and RHO_SIDE by integer floor and isqrt,
                             VALID, EDGE and PASS
``measure_float()``          rho = sqrt(P / (Ex Er)) at the float64 argmax, for
                             the accuracy target
``evaluation_order()``       lag groups in correlator order for both modes,
                             with l_f from the coarse peak
``detect()``                 E8, trigger with holdoff, PRE, timestamps, windows
                             and sequence numbers of a sparse sample stream
``encode_*()``               descriptor, pulse record and job record words
``ContextStats``             STAT register values of a context
``SelfishLru``               trace model of the template cache: private lines,
                             skewed sets and Selfish-LRU
``WarmCache``                warm and cold contexts over ``SelfishLru``: touches,
                             the base and generation latched at dispatch, purges,
                             aborts and site resets, with every access logged
``ready_cycle()``            READY_CYCLE of a job
``watchdog_expiry()``        watchdog expiry over the warm cycles of a job
``share_order()``            sites of back-to-back pulses under deficit round
                             robin with one pulse dispatched ahead
``rt_admitted()``, others    admission, L_RT, T_wait, credit, share and the
                             remaining work of a resumed pulse
===========================  ====================================================

``SelfishLru(ways=8, sets=128, contexts=16, selfish=True)`` takes accesses as
``access(ctx, line_addr)`` and returns ``(hit, way, evicted)``, where ``ctx``
is the global context number, ``line_addr`` is the byte address divided by 64,
``way`` is the hit or victim way and ``evicted`` is the ``(ctx, line_addr)``
that was replaced, or None. A line is tagged with its owning context, a read
hits only a line of its own context, and the set is set(A, c) of the
specification (``cache_set()``), with CTX_W the width of a context number of
the build. A miss installs its line at once, so a later access of the same
context to that line hits, which stands for a miss merged into a live fill.
``fills()`` returns the misses of a trace in order, which give the fills the
template master must issue. With ``selfish=False`` it is plain LRU.
Invalidation by context (poisoned fill), by site (site reset) and of one
context's lines of a template (template swap) is provided.

``WarmCache(build)`` keeps, for every context, its current base and
generation and the (base, generation) it is warm on, or None while it is
cold. ``activate(ctx, rt)`` stands for a job that becomes active and touches
the template when the context is cold or the job is real-time, and
``touch(ctx, stop, error)`` walks the lines in address order as accesses of
the context, cut short by a cancel or ended by an error line. ``dispatch()``
returns the latched (base, generation), only on a warm context, and ``run()``
reads that template and releases it, so the old base of a swap is purged
once its last dispatched pulse has run. ``write_base()`` makes the context
cold, ``poison()`` and ``site_reset()`` invalidate lines and make contexts
cold, and a timeout keeps them warm. ``misses(low, high, since)`` gives the
misses of the log in access order, touches included, which are the fills the
tests expect.

The model checks itself with ``python3 dv/model/saw_model.py --selftest``. The
self-test compares the correlation with a direct sum, checks that a template
equal to the window gives RHO 0x8000 at lag 0 and phase 0, that delays of
-32 and +31 are flagged and fail, that invalid results report zeros, the tie
and side-lobe rules, the capture rules on hand-worked streams and the
encodings. For the cache it checks that set(A, c) is a bijection for every
context of 4 to 32 contexts, that two contexts of one site on one template
each miss once and then hit their own copy, that the four contexts of a site
on one 4 KiB template take exactly two ways of every set and sixteen copies
all eight, a hand-worked Selfish-LRU victim order in one set with two owners
and an invalid way, that a swap purge keeps a sibling's copy, LRU equivalence
for one context against an independent LRU with other contexts' lines
resident, and the preemption bound of the specification, section 9.2, over
400 random preempted traces, half of them on a template that both contexts
use. For warm and cold contexts it checks that a touch misses every line of
a cold template and the pulse after it hits, that a real-time acceptance
touches a warm context too, that a timeout keeps the lines and a poisoned
fill or a poisoned touch line removes them, that a site reset makes only
its own contexts cold, that a pulse dispatched before a base write keeps and
reports the old generation and delays the purge, that a cancelled touch warms
nothing and a swap back misses on every line, the ready cycle, and a watchdog
that skips cold spans. It also checks the scheduling limits of the default
build.

3. Testbench
============

The top-level testbench is ``tb_top`` in ``dv/top``. Its parts are listed in
the following table.

========================  ======================================================
Part                      Function
========================  ======================================================
stream source             one per port, plays a stream file of 192-bit beats
                          with optional TVALID gaps and flags TREADY low while
                          the port is enabled
AXI4 memory               host memory behind both masters, with random latency,
                          backpressure on every channel, out-of-order and
                          interleaved read data across IDs, and SLVERR or
                          DECERR on address ranges; checks burst legality and
                          stable payloads
AXI4-Lite driver          register accesses with random BREADY and RREADY
host                      fills descriptor rings, services each site on its
                          interrupt, checks the phase bit of every entry and
                          that CQ_PROD never runs ahead of completed writes
scoreboard                matches records by site, context, tag and index,
                          compares every field and reserved bit, checks pulse
                          order within a job and a context, and logs job cycles
reset monitor             every ready and valid output low during reset
TREADY monitor            in the runs that start it, TREADY of every port in
                          every cycle against CAP_CTRL.ENABLE and
                          SITE_CTRL.ENABLE as written on the register bus and
                          the site errors answered on the ring master
watchdog                  ends the run when its cycle budget is spent
========================  ======================================================

Each run ends with the line ``tb_top <test>: N passed, M failed`` and exits
nonzero on any failure. ``dv/top/check_top.py`` then reads the dumped records
and fails when its input is missing or cannot be parsed, when a pulse record
has no window, when RHO differs from the float64 rho by more than 2^-12, or
when the lag or phase differs from the float64 argmax. In the runs whose jobs
claim windows that only the run decides (rt_lone_site and isolation_cold),
``dv/top/check_records.py`` matches each pulse record of those contexts to the
window that its SEQ names. It runs the model on that window and compares every
field of the record, and it compares rho, lag and phase with float64 under the
limits above. It fails when the INDEX of a job's records does not count up
from 0, when SEQ does not increase within a job, when a SEQ names no window of
the port, when a record belongs to a job that is not listed, or when a job
leaves fewer pulse records than the generator requires. In the runs whose
generator asks for it, ``dv/top/check_top.py`` then runs the preemption check
of ``dv/top/check_preempt.py`` (section 4.3) on the record timing that the
testbench dumps beside the records: the first cycle in which each record write
was offered on the write address channel of the ring master with the writes
still open then (``record_cycles.txt``), the cycle of every template read
(``template_reads.txt``), and the cycle of the first beat of every capture
stream (``sources.txt``). In large/four_ports it also bounds the occupancy of
the admitted real-time job from its job record (section 4), and in the
isolation_cold runs it checks the real-time jobs matched by SEQ and their
latency with ``dv/top/check_cold.py`` (section 4.2).

The TREADY monitor follows each write of CAP_CTRL or SITE_CTRL from the
cycle in which both of its channels are taken (the accept) to its response.
The specification does not state in which of these cycles a register reads
the written value, only that a read accepted with a write sees it and a
read after the response does, so TREADY must change once, in a cycle from
the accept + 1 to the response + 2. After the error response of site s
(the write response of a record or the last beat of a descriptor read)
TREADY must keep its value to the third cycle after it and be low from the
fourth, or by 4 + 2s cycles when an error of another site was answered
within 2 x NUM_PORTS cycles before. The monitor is started before the first
enable write. It fails a run that writes an enable of a site whose halt has
not yet been read back, or that resets a site, because it does not model
these.

A unit testbench in ``dv/unit`` must not change an input of its unit in the
time step of the rising edge at which the unit samples it, because the order
of the processes within that step is free and the result would depend on the
simulator. The sequences and stand-ins change the inputs at the falling edge,
a time unit after either edge, or with nonblocking assignments at the rising
edge, and a monitor reads the outputs at the rising edge or once the inputs of
the cycle are set. A sequence step that must take effect only after the next
rising edge is written at the falling edge with an intra-assignment event
control (``x <= @(posedge clk) v``). Verilator keeps one pending update per
such statement, so none of them may run twice before that edge.

4. Test Plan
============

The top-level tests are listed in the following table. Each runs in the
default build unless its name carries another build, and each is a make
target of ``dv/top/top.mk`` named build/test.

====================  ============================  ==================================  ==================
Test                  Stimulus                      Checks                              Target
====================  ============================  ==================================  ==================
one_port              port 0, seven pulses, four    every record field, job records,    end to end
                      contexts in both modes, an    RT and RT_OVERRUN, interrupts,
                      admitted and a refused        capture counters, idle state
                      real-time job, a job without
                      pulse records
stats                 as one_port                   the statistics registers of every   statistics
                                                    context
four_ports            every port, six pulses each,  every record field, ring wraps      end to end
                      TVALID gaps, memory           under backpressure, admitted
                      backpressure, interleaving,   real-time templates filled by
                      real-time jobs accepted once  their touch alone, the
                      every other touch has been    occupancy of each admitted
                      answered, in the large build  real-time job against Q
                      the admitted job's windows
                      in one burst ahead of every
                      other port
zero                  a threshold of zero on a      invalid results with zero fields,   corner case
                      zero stream, zero template    skipped zero phases
                      phases
edge                  pulses tuned to peak at -32   EDGE set and PASS clear at the      corner case
                      and +31 in both modes         edges, clear one lag inside
errors                bad descriptors, SLVERR and   BAD_DESCRIPTOR, POISONED and        containment
                      DECERR touch fills, a         TIMEOUT records, the expiry timed
                      watchdog with no pulses       from the last touch fill,
                                                    ERR_CAUSE, FAULT, other sites
                                                    unchanged
reset                 global reset in mid-traffic,  quiet outputs in reset, the write,  reset rules
                      then a write, a read and a    read and beat in the first cycle
                      beat in the first cycle       served normally, samples counted
                                                    from the end of the reset
site_reset            site 1 reset while its        no record of its aborted jobs,      containment
                      pulses queue, then new jobs   registers and statistics at reset,
                                                    other sites exact
registers             register accesses only        reset values, field widths,         register map
                                                    SLVERR cases, template base halves
throughput            four ports at 2,400 cycles    no dropped window, bounded job      throughput
                      per pulse, then a burst at    latency, correlator busy at least
                      1,800 cycles, warm cache      85 % over the burst
accuracy              2,000 pulses at 10 to 40 dB,  exact records, then rho within      accuracy
                      random delay, phase and       2^-12 of float64 and lag and
                      amplitude                     phase equal
isolation             ports 0 to 2 each with a      every record, every real-time job   isolation
                      400-pulse background job and  within N x W_pulse + 2,048 + 64,
                      40 real-time jobs of 1 to 3   no window dropped or skipped on
                      pulses in bursts, the last    ports 0 to 2, the last port within
                      port flooding every holdoff   its quota and the other reserves,
                      with two background jobs      every preempted pulse resumed
                                                    within its remaining work and a
                                                    switch (section 4.3)
fair3_equal           ports 0 to 2 backlogged on    shares of sites 0 to 2 within 2 %   fairness
                      four contexts each, port 3    of their weights, every record
                      flooding without jobs, equal
                      weights, streams started
                      with every template warm
fair3_skewed          as fair3_equal, weights 48,   as fair3_equal                      fairness
                      72 and 128 (8 on port 3)
fair4_equal           as fair3_equal, port 3        shares of all four sites within     fairness
                      backlogged by two flooding    2 % of their weights, every
                      jobs                          record
fair4_skewed          as fair4_equal, weights 112,  as fair4_equal                      fairness
                      48, 48 and 48
rt_sites              real-time bursts on two,      L_RT with k of 1, 2 and 3, no       real-time bounds
                      three and four sites at       abandoned job while k is 1,
                      once, a background job on     every record, every preempted
                      each, streams started with    pulse as in isolation
                      every template warm
fair_equal,           mid and large builds, the     shares of the backlogged sites and  fairness
fair_skewed           flooding port backlogged      the flooding port within 2 % of
                      beside one or two sites,      their weights, every record
                      equal or skewed weights,
                      streams started with every
                      template warm
preempt_fill          a warm background pulse       its result exact after the          corner case
                      whose lines eight contexts    preemption, a refill of its own
                      of sites 1 and 2 evicted,     copy open over the 32 cycles after
                      refilling on slow fills and   the real-time job is ready, each
                      preempted by a real-time job  line filled as the model predicts
preempt_share,        as preempt_fill, on a         as preempt_fill, each context       corner case
preempt_repeat,       template that both contexts   fills its own copy
preempt_next          use, three preemptions of
                      one pulse, an evicted next
                      pulse
swap_job              TMPL_BASE written while the   every record from the template of   corner case
                      first pulse of a job runs     its GEN, SWAP_PENDING held by the
                      and during a real-time        running pulse and the SLVERR of a
                      touch, old buffer rewritten,  second write
                      swap back
swap_prefetch,        writes swept across the       no record mixes two templates, a    corner case
swap_rt_prefetch      prefetch of the next pulse    pulse dispatched before the write
                      of a touched template         on the old one, real-time jobs
                                                    without RT_OVERRUN
cold_neighbour        four cold contexts of other   real-time latency within L_RT,      corner case
                      sites fill every miss         no RT_OVERRUN
                      register
cold_single_slow      one cold neighbour context    as cold_neighbour                   corner case
                      with fills of 400 cycles
cold_neighbour_slow   a warm context of site 1      a refill of that context on the     corner case
                      with every line evicted by    bus from before the real-time job
                      eight contexts of sites 2     is ready until its second pulse
                      and 3 runs two pulses on      may start, the real-time job done
                      fills of 1,500 cycles when a  first, within L_RT and without
                      resident real-time job of     RT_OVERRUN, every record and fill
                      site 0 arrives                as the model predicts
rt_evict              another site's swap evicts    latency within L_RT, 64 lines       corner case
                      a real-time template before   refilled
                      acceptance, the other copies
                      placed in its sets
rt_admit              N at the admission limit and  RT and RT_OVERRUN, job unchanged    admission
                      N + 1 in both modes, a mode   by later register writes
                      change after acceptance
cap_faults            claim FIFO overrun, quota     OVERRUNS, WINDOW_SKIPPED,           containment
                      refusal, two flooding ports   CTX_OVERRUN, CAP_DROP_NOSEG and
                                                    CAP_DROP_DRAIN, other sites lose
                                                    no window
ring_full             a completion ring left full   only that site is delayed           containment
                      for 12,000 cycles
cpl_stall             AWREADY and WREADY of the     every pulse and job record of       end to end
                      ring master held low for      every site written once and
                      10,000 cycles while every     exact, no record lost or repeated,
                      site runs ten windows in      the writes held back for at least
                      both modes back to back       9,000 cycles of the stall
site_lines            site reset while the site     SEG_USED 0, registers at reset,     containment
                      owns lines, segments and a    its lines refetched once, late
                      fill in flight                fill dropped, other sites exact
site_pair,            two sites reset back to       as site_lines                       containment
site_enable           back, a reset while CTRL is
                      toggled
site_abort            a poisoned fill and a         POISONED and TIMEOUT records,       containment
                      watchdog expiry on one site   other contexts and sites go on,
                                                    others lose at most one lag group
site_desc_error,      descriptor read and           the site halts and restarts on      containment
site_cpl_error        completion write errors       ENABLE, registers kept, others
                                                    exact
site_capture          site reset with capture       TREADY low in reset, counters       containment
                      running                       cleared, first beat after it
site_halt_tready      a completion write error on   TREADY of every port in every       containment
                      site 1 and a descriptor read  cycle (section 3), each halted
                      error on site 3 while every   port low from the fourth cycle
                      port is offered a beat in     after its error response until
                      every cycle, CAP_CTRL         the write that enables it again,
                      cleared and set on the        the other ports high throughout,
                      halted site 1, site 3         a beat refused in at least 300
                      restarted with CAP_CTRL       halted cycles of each, no window
                      clear and its port enabled    in flight at either abort, every
                      after the restart             record after the restarts
site_ring_writes      CQ_SIZE, CQ_BASE and CQ_CONS  every such write answered with      containment
                      behind CQ_CONS, past CQ_PROD  SLVERR and the registers kept,
                      and past the ring end,        every record of both sites exact
                      written while two jobs of     and inside its ring
                      site 1 post pulse records on
                      an 8-entry ring, then
                      CQ_SIZE with ENABLE clear
cache_preempt         a real-time context preempts  the fills of each step as the       template cache
                      a background context on the   model predicts them, extra misses
                      same template, after seven    per set within the real-time
                      other copies fill the ways    lines of that set, L_RT, order of
                      and the touch evicts the      completion, every record
                      background copy
cache_swap_sibling    one context swaps away from   the sibling refills no line and     template cache
                      a template while its          meets L_RT without RT_OVERRUN,
                      sibling's real-time pulse     the swapper refetches each line
                      reads it, then swaps back     once, every record
throughput_shared     as throughput with all four   correlator busy at least 85 %       throughput
                      contexts of a site on its     over the burst, no dropped or
                      one template, each window     skipped window
                      measured by every context
isolation_shared      as isolation with the         as isolation                        isolation
                      real-time and background
                      contexts of a site on one
                      template
isolation_cold        as isolation, the streams     every real-time record matched      isolation
                      started once the jobs are     to the window its SEQ names,
                      accepted, with every          every real-time job whose
                      real-time template still      windows come in one burst within
                      being touched                 N x W_pulse + 2,048 + 64,
                                                    otherwise as isolation
site_each             each site reset in turn with  every record of the other sites,    containment
                      queued pulses while the       SEG_USED 0, the reset site's jobs
                      other three wait on windows   on fresh rings exact
site_abort_rt         as site_abort, with single-   as site_abort, the real-time        containment
                      pulse real-time jobs on       records included, and L_RT
                      site 2 around the aborts
dispatch_rt_wait      CTRL.ENABLE clear for Q +     both jobs RT without RT_OVERRUN,    real-time bounds
                      1,000 cycles while two sites  L_RT with k of 1 from the later of
                      hold ready real-time jobs,    ready and the enable, each job
                      once before and once after    ready for Q before it, every
                      the first has started, two    record
                      sites backlogged
dispatch_bg_pulse     CTRL.ENABLE clear for 1,500   the pulse running at each stop      real-time bounds
                      cycles while a background     written before the enable, the
                      pulse runs, once as started   real-time jobs RT within L_RT of
                      and once resumed after a      the enable, every record
                      preemption, and a real-time
                      window commits, then the
                      stop swept in 4-cycle steps
                      across that commit
rt_room_return        a three-pulse real-time job   with its second pulse in flight     real-time bounds
                      whose windows come one at a   and the occupancy plus its nominal
                      time, its warm copy evicted   work at or above Q, and with
                      by eight contexts of sites 2  nothing in flight and the
                      and 3 after its first pulse,  occupancy below Q, site 1 at most
                      so that the second pulse      one pulse, two switches and one
                      refills it with one slow      phase later than in a run without
                      line, beside a backlogged     the third window. RT_OVERRUN set
                      site, the third window        and every record exact in both
                      committed once while the      runs, the occupancy after two
                      second pulse is in flight     pulses bounded within Q - W_EXH
                      and once after it has ended   and Q, each template's fills as
                                                    the model predicts
bad_device,           site 3 ends every job by a    every record of sites 0 to 2 at     containment
bad_device_long       poisoned touch or a watchdog  most one lag group later than in
                      expiry, a pair every 6,000    the same run without the fault,
                      cycles, beside three          shares of the run with the fault
                      backlogged sites, site 2      within 2 % over 250,000 cycles
                      with a real-time job on       (10^6 in bad_device_long), every
                      every window                  real-time job within L_RT,
                                                    POISONED and TIMEOUT records with
                                                    DONE 0
warm_swap_touch       TMPL_BASE written while a     the touch cut before its last       template cache
                      cold context's touch walks,   line, no old line read from the
                      the old buffer rewritten,     write on, records of the new GEN,
                      swap back                     every line of the reused buffer
                                                    filled once, records of the
                                                    rewritten template
warm_all_cold         all 16 contexts cold at       every job OK with exact records,    containment
                      power-up and after a reset    each template filled once per
                      of every site, the shortest   round, the last context ready
                      watchdog that covers the      more than one watchdog period
                      jobs once they are warm       after the activations
warm_rt_idle          another site's swap evicts    fills as the model predicts, L_RT   real-time bounds
                      an idle real-time template    with k of 1 for both jobs,
                      in full sets, then its next   READY_CYCLE after the last touch
                      job beside another site's     fill, every record
                      real-time job, and a cold
                      real-time context whose
                      window commits mid-touch
warm_site_reset       site 1 reset and restarted    acceptance to READY_CYCLE within    template cache
                      with four cold contexts       TMPL_LINES x NUM_PORTS x
                      while two sites keep the      (T_FILL + 8) with T_FILL 68,
                      correlator busy, then a cold  site 1 filling lines during that
                      context of site 0             touch and after it, each cold
                                                    template filled once, no record
                                                    of the aborted jobs, every other
                                                    record
warm_swap_dispatch    TMPL_BASE writes swept in     each record from the template of    template cache
                      6-cycle steps across the      its GEN, a record of the new GEN
                      dispatch and first fetch of   at least W_EXH after the last fill
                      the next pulse, background    of the new touch, one of the old
                      and real-time                 GEN within two pulses, switches,
                                                    drains and ring writes of the
                                                    write, RT without RT_OVERRUN
touch_poison          one SLVERR line in a          the touch reaching the bad line     containment
                      template, caught by the       and reading no line twice,
                      touch with the job's windows  POISONED, DONE 0 and no pulse
                      committed and the correlator  record, STAT_PULSES 0, the busy
                      busy, then a watchdog expiry  site not delayed, every line
                      on another cold context       filled again by the next job,
                                                    TIMEOUT 2,048 cycles after the
                                                    touch ends, no refill after it
rt_lone_site          ports 0 to 2 backlogged by    every real-time job RT without      real-time bounds
                      one exhaustive job each, a    RT_OVERRUN and within
                      window every 150 to 400       N x W_pulse + 2,048 + 64, equal
                      cycles, site 3 with five      shares of sites 0 to 2 within 2 %
                      real-time jobs of three       over 120,000 cycles, every record,
                      pulses 20,000 cycles apart    a pulse record of a job that skips
                      and no background work        windows matched to its window by
                                                    SEQ
rt_spaced,            real-time jobs at the         RT set and RT_OVERRUN clear in      admission
small/rt_spaced       admission limit and one       every job record, every record
                      below it in both modes, each
                      window one pulse (at least
                      84 cycles) after the one
                      before, on an idle
                      correlator and, where the
                      build has three sites,
                      beside two backlogged sites
abort_stats\_         41 jobs of one pulse with     the 16 statistics of the context    statistics
watchdog, small/      WATCHDOG 1 and PULSE_REC 1,   after every job record equal to
abort_stats_watchdog  each window 4 cycles later    the sums over the pulse and job
                      than the last against the     records, DONE, PASSED, FAILED and
                      descriptor, across the        INVALID of each job equal to its
                      expiry                        pulse records
abort_stats_site\_    31 site resets swept from     statistics zero after every         statistics
reset                 before the last MAC cycle to  reset, a job record only for a job
                      after the job record          that ended before the reset
small/abort_stats\_   four contexts with pulse      ERR_CAUSE, IRQ_STATUS.ERR, CQ_PROD  containment
cpl_error             records, CQ_SIZE 9, SLVERR    at the failing entry, DQ_CONS, the
                      on a record a chosen number   registers kept, no job or segment
                      ahead of CQ_PROD at memory    left, the records posted, no
                      latencies of 4 to 50 cycles,  assertion failure
                      then a restart
abort_stats_cpl_wrap  pairs of write errors, the    as small/abort_stats_cpl_error      containment
                      second after a restart on
                      entry 8 or 0 of the ring
====================  ============================  ==================================  ==================

The runs rt_lone_site and rt_spaced form the list RT_ADMIT_RUNS of
``dv/top/top.mk``, and the runs named abort_stats the list
ABORT_STATS_RUNS. Both are part of the CI set.

The seven runs from bad_device to touch_poison form the list WARM_RUNS of
``dv/top/top.mk``, each with its own target: ``make
test-top-default-bad_device``, ``make test-top-default-warm_swap_touch``,
``make test-top-default-warm_all_cold``, ``make
test-top-default-warm_rt_idle``, ``make test-top-default-warm_site_reset``,
``make test-top-default-warm_swap_dispatch`` and ``make
test-top-default-touch_poison``. bad_device_long belongs to the long set
(section 4.1) and runs with ``make test-top-default-bad_device_long``. It
measures the shares over 10^6 cycles after a warm-up of 100,000, as the
other runs with the suffix _long do, and its descriptor rings hold 512
entries, because the host posts every real-time job of site 2 at the start
and site 3 keeps all of its jobs queued in the run without the fault. The
real-time context of site 2 is served first, so the shortfall of the site's
windows against its share falls on its background context alone, which
falls behind twice as fast as a context of sites 0 and 1. With the margin
of 1.5 % of the short run, that context filled its claim FIFO about
920,000 cycles into the run without the fault, skipped window 306 and
failed the record check, so bad_device_long spaces the windows of site 2
with a margin of 0.75 %.

The specification does not give the order in which misses are issued, so
the cache tests compare the fills of each step, between marks in the script,
as a set against the model's misses of that step. A fill carries no context,
so the copies of one template are told apart by the step in which they are
filled.

The specification promises a real-time job that it is never demoted only
while its template is resident (sections 8.3 and 9.5). four_ports accepts
its real-time jobs only once the touch of every other context has been
answered, and then waits for their own touches, so that their copies are
the youngest lines of their sets. In the mid and default builds every
template of the run fits its sets, which the generator checks with the
set index of the model, so no line is evicted once touched.

In the large build the 19 templates of 8 KiB outgrow the cache, and each
takes one line of every set. There the six windows of the admitted
real-time job of site 2 arrive first, 80 beats apart from beat 64, and the
first window of every other port comes after that burst, so no pulse of
another port runs between the acceptance touch and the first window. The
completion ring of site 2 holds all of its 21 records, so that no pulse of
the job waits for room. From the second window on the job then always has
a ready pulse, which holds the correlator's next slot, and a pulse of
another port can take that slot only once the job's last pulse runs. The
cache is then accessed, besides the job, only by the touch of site 1's
real-time context, the pulses of the two background contexts of site 2
and, during the last pulse, the prefetch of one other pulse. Under
Selfish-LRU a line of the real-time copy is evicted only once seven lines of
other contexts have been accessed in its set since its own last access, so
the copy stays resident for the whole job. The run also checks that the
template of each admitted real-time job is filled by its touch alone, as
the model predicts for a resident template, which shows that no line was
lost.

The occupancy of the admitted real-time job of large/four_ports is bounded
from its job record, because the correlator's cycles are not visible at the
ports. The pulses of the job occupy the correlator between READY_CYCLE and
the last MAC cycle, and the job record follows that MAC by the 45 drain
stages of the specification, section 10.1. ``dv/top/check_preempt.py``
therefore prints DONE_CYCLE - READY_CYCLE - 45 as the most the job can have
occupied, and its margin against Q, and fails when the job record is
missing or shows a demotion. The bound also counts the wait for the first
MAC and any wait for a window or for ring room, so it is close only for a
job whose pulses run back to back. The real-time windows of the mid and
default builds come 3,000 beats apart, and their occupancy is not measured.

The specification says of CTRL.ENABLE only that the scheduler dispatches
while it is set. The dispatch tests take a stop to end no pulse already
dispatched, so that a running pulse reaches its boundaries and ends, and
take the wait limit and L_RT of a job that became ready during a stop to
count from the write that sets ENABLE again. Both jobs of dispatch_rt_wait
have resident templates and one other real-time site each, so neither may
be abandoned or demoted.

rt_room_return gives the room rule of the specification, section 8.3, its
two cases. The acceptance touch of the real-time job installs its template,
and its first pulse runs on an idle correlator. Eight contexts of sites 2
and 3 then touch templates placed in the sets of that copy and run one pulse
each, so under Selfish-LRU every line of the copy is evicted while its
context stays warm (section 9.5). The second pulse refills the copy beside a
backlogged site 1, and one line answers 650 cycles later than the others, so
that pulse stalls for more than 650 cycles less one phase of prefetch. The
job has no ready pulse while the second pulse runs, so it gives up the turn
and wins it back when its third window commits. The model checks that the
touches evict the whole copy, and in every run the fills of each template
must be those it predicts: the real-time template twice, by the touch and
by the second pulse, and every other template once. The run is made three
times from a global reset, first without the third window. In that run and
in the run with the third window after the second pulse has ended, the
testbench sums the spacing of site 1's pulse records beyond W_EXH up to a
mark before the third window. The sum holds the second pulse's occupancy and
any recompute of site 1, and it must lie between Q - 2 x W_EXH and
Q - W_EXH - 16.

The same two runs bound the job's occupancy after two pulses and fail
unless it lies between Q - W_EXH and Q. The first pulse takes at least
W_EXH cycles and at most the cycles from the commit of its window to its
record, and the commit is bracketed by two reads of CAP_COMMITTED. The
second takes the cycles site 1 lost, give or take one phase and two
switches (64 cycles).

In the second run the third window commits about 1,150 cycles into the
second pulse, and the record of the second pulse must follow the mark taken
at the commit by 100 to 250 cycles, so the pulse is still on the correlator.
Its record must also follow the commit of its window within 16 cycles of the
first run, so that the two runs agree up to the third window. The occupancy
at the third commit is then at least the lower bound of the first run, less
the cycles from that commit to the record and the 16 cycles, and it must
reach Q - W_EXH, so that the occupancy plus the nominal work of 512 cycles
is at or above Q. The rule forbids the third pulse there, and the job is not
demoted, because a pulse of it is in flight. Once the second pulse has ended
the rule counts the occupancy alone, which is below Q, so the third pulse
may then start as real-time, as in the third run, and the same limit for
site 1 applies. That the third pulse is not dispatched beside the second one
does not show in the records, and the scheduler bench checks it
(``make test-unit-sched``).

In the third run nothing is in flight when the third window commits and the
occupancy alone is below Q, so the third pulse may start as real-time. It
cannot finish before Q, so the job is demoted and its record carries
RT_OVERRUN. Site 1's records may then come at most one exhaustive pulse, a
switch each way and one phase of its own preempted pulse (576 cycles) later
than in the first run.

Until the warm-before-run change the stall came from a template swap just
before the second window, which left the new template's lines to the
second pulse. The swap now makes the context cold, and the touch of the new
template took the slow fill before the pulse could run, so the job stayed
far below Q and the run failed. The eviction by other sites' contexts gives
the stall to a warm context instead. The second window commits while a
pulse of site 1 runs and the next pulse of the same context waits in the
correlator's next slot. That next pulse is withdrawn, so the second pulse is
dispatched a few cycles after it becomes ready and preempts site 1 once the
first phase of its evicted copy has been filled. The third window of the
second run is placed for that start (beat 5,640 of the stream), and a
second pulse that started later, or a third window placed earlier, would
fail the check of its record against the commit.

cpl_stall holds AWREADY and WREADY of the ring master low for 10,000 cycles
from about 2,500 cycles after the streams start, while every site runs ten
windows through an exhaustive and a coarse-then-fine context. The completion
rings have 64 entries, so room in them never stops the work, and the records
produced in the stall must wait inside the block. The scoreboard fails on a
missing, repeated, unexpected or out-of-order record and on any wrong field,
and the testbench fails when the block presented no write in more than 1,000
cycles of the stall.

A context holds at most one line of its template in a set, so the expected
fills of these tests are the same under plain LRU, and the ownership bit of
the victim key only matters while a context holds lines of two templates
during a swap. The model self-test checks that bit on a hand-worked set.

4.1 Builds
----------

The CI set runs every test above but fair_equal, fair_skewed and
bad_device_long in the default build, and the tests of the following table
in the other builds, whose parameters are set by their file lists. The long
set, which ``make signoff`` runs beside the CI set, holds the other tests of
the table.
A test of several ports uses
every port of its build, except the isolation and fairness tests of the large
build, which leave the ports they do not list idle. site_reset needs three
sites, so the small build runs neither.

=======  =====  ========  ======  ======  ====================  ===================
Build    Ports  Contexts  Window  Phases  CI tests              Long tests
=======  =====  ========  ======  ======  ====================  ===================
small    1      4         32      4       one_port, accuracy    none
mid      2      8         96      8       one_port, four_ports  accuracy,
                                                                fair_equal,
                                                                fair_skewed
default  4      16        64      16      every test of the     fair4_skewed_long,
                                          table above but       bad_device_long
                                          fair4_skewed_long
                                          and bad_device_long
large    8      32        128     16      one_port,             accuracy,
                                          four_ports,           isolation,
                                          site_reset            isolation_cold,
                                                                rt_sites,
                                                                fair_equal,
                                                                fair_skewed
=======  =====  ========  ======  ======  ====================  ===================

The accuracy pulses of the mid, default and large builds run as parallel
parts with their own seeds, so that a part takes about as long as the other
runs. The parts and pulse counts are listed in the following table. The target
build/accuracy_total then fails unless every part has passed and together they
checked at least 2,000 pulses.

=======  =====  ===============  ======
Build    Parts  Pulses per part  Pulses
=======  =====  ===============  ======
small    1      2,000            2,000
mid      8      250              2,000
default  8      252              2,016
large    16     128              2,048
=======  =====  ===============  ======

The single 2,000-pulse run of the mid, default and large builds gives the same
check in one process and runs outside CI (``make -f dv/top/top.mk extra``).

4.2 Isolation and Fairness
--------------------------

The last port of the build floods (port 1, 3 or 7 in the mid, default and
large builds). It replays a period of garbage without end, the least common
multiple of W and 64 samples, so it triggers a window every period and all
of its windows hold the same samples. Which of them its full claim FIFOs take
depends on timing, so its pulse records are compared with the model's record
of that one window with the sequence number masked and the timestamp compared
only below the lowest set bit of the period (bits 5 to 0, or 6 to 0 in the
large build). The records of
the other sites are compared as in the other tests. The testbench samples
SEG_USED and SEG_FREE every 2,000 cycles and fails when the flooding site
holds more than its quota or the free segments fall below the unused reserves
of the other sites, allowing two segments per site for the reads in flight.

In the isolation run each backlogged site receives bursts of one to three
windows, each claimed by a background and a real-time context. The bursts of
the three sites are staggered by a third of their period, so that a
real-time job normally meets at most one other, and they arrive about 3 %
slower than a quarter of the correlator serves them. A site may fall up to 2Q
and one pulse behind its share after real-time work, and a faster supply
would turn that debt into claim FIFO overruns. In the large build W_EXH is
1,024 cycles, so an exhaustive real-time job holds a single pulse. Sites 0
and 2 then run exhaustive real-time jobs of one pulse and site 1
coarse-then-fine jobs of one to three pulses, each checked against its own
W_pulse. Switch and recompute cycles weigh more on the 336-cycle
coarse-then-fine pulses, so there the bursts arrive 10 % slower than a
quarter of the correlator serves them. The period follows from the heaviest
site's load and is 8,448 cycles in the default build and 12,096 in the large
build. Ports 3 to 6 of the large build stay idle with
weight 0 and no reserve, and the four ports in use get weight 64.

A template of the large build takes one way of every cache set, so at most
eight contexts keep their templates resident. The rt_sites run of the large
build therefore uses ports 0 to 3 with a background and a real-time context
each, with weight 64, and leaves ports 4 to 7 idle. Its even sites run
exhaustive real-time jobs of one pulse and its odd sites coarse-then-fine jobs
of one to three pulses. The period of its bursts is the work of the largest
group and 30 %, which gives the 12,000 cycles of the default build.

The windows of a real-time burst are 40 beats apart, and five window lengths
(80 beats) apart in the large build. The window buffer takes one row a cycle
from all ports together, so bursts of 16-row windows arriving at once on four
ports 40 beats apart would overflow the staging buffers and be counted in
CAP_DROP_DRAIN.

The templates of these runs stay resident, so that no pulse waits on a
fill. The set index of a line is skewed by its owning context, and the lowest
bit of the context selects the half of the sets. Each base is therefore
placed so that the templates of a run, in the order the test numbers them,
fall in alternate halves after the skew. A template of the default build
fills 64 sets, and this placement keeps at most seven templates of the fair4
runs in one set of eight ways, where the same bases without the skew taken
into account would put fourteen.

Shares are measured from the completion rings, whose record writes the
testbench logs with the cycle of their write response. The span starts at the
first pulse record of the lowest-weight backlogged site after a warm-up and
ends at that site's first pulse record at least the span length later, so its
own count holds no partial pulse. The share of a site is its pulse count in
the span times W_pulse, divided by the sum of that product over the backlogged
sites, and it must lie within 2 % of WEIGHT_s divided by the sum of their
weights. A site with no jobs is not backlogged, so the flooding port of the
fair3 runs does not count. Each context receives six windows in quick
succession and then windows about 1.5 % faster than its share serves them,
so that its claim FIFO neither empties nor overflows, and a skipped window
fails the record check. The first six windows of a port are 40 beats apart,
or further apart where the ports in use, the flooding one included, would
otherwise write more than four fifths of the window buffer's one row a
cycle. That gives 60 beats in large/fair_equal and 140 beats in the large
_long runs.
A site touches its contexts one after another (specification, section 9.5),
and a context that becomes warm late stays as far behind for the whole run,
because the site's pulses are then shared equally among its contexts. The
streams therefore start once every template of the run, those of the
flooding port included, has been filled line by line, and 400 cycles more
for the last installs.

The isolation and rt_sites runs start their streams in the same way. The
first jobs of an isolation run would otherwise become ready together once
their contexts are warm and run back to back, which takes the site's
deficit below -Q, outside the bound of the specification, section 8.4, and
the real-time jobs of rt_sites are promised their bounds only with their
templates resident. The cache is empty at the start, so every
line of every template is filled exactly once, and contexts that share a
template fill one copy each, so isolation_shared waits for two fills of
each line of a shared template. The eight 8 KiB templates of large/isolation
and of large/rt_sites take the whole cache. The wait is limited by the touch
time of the specification, section 9.5, for the two contexts that each site
walks, with T_FILL taken at the runs' longest memory latency of 60 cycles.
That gives 196,608 cycles in the large build and 49,152 in the default
build, and a run whose fills are not all issued within it fails. rt_sites
waited a fixed 8,000 cycles before, while the touches of the large build
took longer.

isolation_cold runs the isolation stimulus with the streams started as soon as
every job has been accepted, and it fails unless some line of each real-time
template is still unfilled at that point. The real-time context of a site then
holds its active and pending jobs while its template is touched, so a window
committed while both hold their counts is claimed by no job of the context
(specification, section 8.1), and every later job takes later windows. The
real-time records of the run are therefore matched after it by SEQ (section
3), and every field is compared with the model and rho with float64.
``dv/top/check_cold.py`` then fails when the windows of a job do not follow
one another in commit order or come before those of the job ahead of it, when
a job other than the one claiming at the end of the stream is unfinished, or
when the counts of a job record differ from its windows. A job whose windows
span two bursts waits for its later windows, which the specification, section
8.4, leaves outside its bound. Only the other jobs are therefore held to N x
W_pulse + 2,048 + 64, and at least a quarter of the jobs of each site must be.
The other checks are those of isolation.

A span of 10^6 cycles with the flooding port takes about two minutes of
simulation CPU time (123 s for default/fair4_skewed_long), so the other CI
runs measure over 250,000 cycles after a warm-up of 25,000 cycles. Over that
span one credit and one pulse stay below 2 % of a share only for weights of
48 or more, so the skewed CI runs keep to those. The runs named with the suffix _long measure
over 10^6 cycles after a warm-up of 100,000 cycles, with the skewed weights
16, 72 and 160 (fair3) and 128, 80, 40 and 8 (fair4) at the edge of the stated
range. default/fair4_skewed_long and default/bad_device_long are the share
measurements over the 10^6 cycles of the requirement in the long set, the
first with a flooding port and the second beside a bad device, and the other
long runs belong to the extra set.

In the mid and large builds the fair_equal and fair_skewed runs keep the
flooding port backlogged beside one or two sites, and their _long variants
add more sites and the edge of the range. A template of the large build
fills 8 KiB, so each of its sites runs one context, which keeps every
template of the run resident. The weights are listed in the following table,
with the backlogged sites marked by an asterisk and the flooding port last.

===========================  ======================================  =========
Run                          Weights                                 Span
===========================  ======================================  =========
mid/fair_equal               128*, 128*                              250,000
mid/fair_skewed              200*, 56*                               250,000
mid/fair_skewed_long         248*, 8*                                10^6
large/fair_equal             72*, 72*, 8, 8, 8, 8, 8, 72*            250,000
large/fair_skewed            128*, 8, 8, 8, 8, 8, 8, 80*             250,000
large/fair_equal_long        35* (ports 0 to 5), 8, 35*              10^6
large/fair_skewed_long       8*, 16*, 32*, 48*, 64*, 40*, 8, 40*     10^6
===========================  ======================================  =========

Over the 250,000 cycles of the CI runs, 8 x WEIGHT_s + W_EXH stays below
2 % of every backlogged share, which with the 1,024-cycle pulses of the
large build allows only two or three backlogged sites. A weight of 8 in the
large build gives a share of about 32,000 cycles over 10^6 cycles, of which
one pulse alone is 3.2 %.

4.3 Preemption Loss
-------------------

The isolation, isolation_shared and rt_sites runs check the time that a
preempted background pulse takes to finish after the real-time pulses that
preempted it. The check uses only the port timing of the records. Every
pulse runs the same drain (specification, section 10.1), so the cycles in
which its pulse record is offered on the ring master give the order in
which pulses leave the correlator, and the spacing of two records is the
work and switch cycles of the later pulse plus whatever ran between them.

A pulse of a real-time job (its job record has RT set and RT_OVERRUN clear)
marks a preemption when its record follows the previous pulse record by more
than its own work plus half a lag group. The excess is the work that the
preempted pulse did before the preemption point plus two switches. The first
background record after the real-time pulses belongs to the resumed pulse,
because a background pulse never runs while another is suspended. Its
remaining work is ``resume_work()`` of the model: the work from the first lag
group of the phase that the excess reached (exhaustive) or the whole pulse
(coarse-then-fine), as the specification, section 8.3, states. Its record
must follow the last real-time record by at most that remaining work plus
the switch of 16 cycles of the specification, section 8.3. A pulse that is
preempted again before it ends advances, at every further excess, from the
point at which it resumed.

Each switch may take up to 16 cycles, so the limit takes the phase reached
by the excess less 32 cycles, which is the least work the pulse can have
done. A coarse-then-fine real-time pulse may end its coarse pass up to T_CF
early, so its excess may be up to T_CF larger. The check therefore catches a
pulse that reruns from its start only when it had done one phase and 32
cycles before the preemption, or one phase and 48 cycles behind a
coarse-then-fine pulse (64 and 80 cycles in the default build, 96 and 112
in the large build), and a resume one phase too early is not always caught.
The figure it prints, the resume beyond the remaining work,
is taken from the phase of the whole excess, as is the work done twice, the
cycles that the resumed pulse took beyond the work it had not yet done.

A preemption is not judged when its excess cannot be work of the resumed
pulse, and the run reports how many were left out and why:

* the excess is longer than the pulse, so the correlator was idle,
* the last sample of the resumed pulse's window reached its port less than
  W_EXH + D before the record that preceded the preemption, so the
  correlator may have been idle before the preempted pulse started,
* a template read lies in the span, so a pulse may have stalled, or
* a real-time job that ended with RT_OVERRUN was active in the span, so the
  excess may be an abandoned real-time pulse.

The check fails on a resume past its limit, on a missing or unreadable
input, and when it judges fewer preemptions than its test asks for, which
is 20 in the isolation runs and none in rt_sites. Neither the default nor
the large rt_sites run has a preemption, because the real-time pulses of a
burst run before the background pulses of the same windows and the
correlator is idle between bursts, so the check judges nothing there. Its
gaps before real-time pulses are all longer than a pulse. In the large
isolation run the check judges 116 preemptions, all within their remaining
work, with at most 60 cycles of work done twice.

4.4 Aborts in the Correlator
----------------------------

Three runs abort a job of site 1 while one of its pulses is in the
correlator, running or suspended. Each plays its stimulus twice from a global
reset, first without the fault and then with it, as site_abort does, and
every record of sites 0, 2 and 3 in the run with the fault may come at most
one lag group (8 cycles) later than its twin in the run without it. Site 2
runs a single-pulse real-time job on each of its windows. The runs form the
list ABORT_RUNS of ``dv/top/top.mk``, which is part of the CI set, and each
has its own target (``make test-top-default-<test>``). They are listed in the
following table.

========================  ===============================  ========================================
Test                      Fault                            Where the fault lands
========================  ===============================  ========================================
abort_running_watchdog    watchdog of 27 x 1,024 cycles,   second pulse waiting for its refills of
                          evicted lines 500 cycles late    phase 13, after those of phase 12
                                                           have been installed
abort_running_fill_error  line 53 (phase 13) answered      second pulse waiting for that refill
                          SLVERR, evicted lines 500
                          cycles late
abort_suspended_poison    line 48 (phase 12) answered      second pulse suspended by the real-time
                          SLVERR 250 cycles late           pulse of site 2 in phase 11, its refill
                                                           of line 48 on the bus
========================  ===============================  ========================================

The victim is context 0 of site 1. Its template base lies 1 KiB past a
4 KiB boundary, so the lines of phases 0 to 11 fall in one half of the cache
sets and those of phases 12 to 15 in the other. Its job of three pulses is
touched and runs its first pulse on a window of its own. Eight contexts of
sites 0, 2 and 3 then touch templates that fill the second half and run one
pulse each, which evicts the 16 lines of phases 12 to 15 while the victim
stays warm (specification, section 9.5). The model replays these accesses
and checks that exactly those lines are evicted. Every other template lies in
the first half, where nothing is evicted. Context 1 of site 1 claims the same
windows as the victim, so each of them is referenced twice. The second pulse
of the job then runs phases 0 to 11 from resident lines and refills the
rest, and its third window commits 100 beats after its second. The memory
answers every read in 20 cycles, with the added latencies of the table.

Whether a pulse is in the correlator is not visible at the ports, so each
run shows it from the template master and the records. The run without the
fault is the reference, and both runs must issue the same template reads on
the same cycles, counted from the start of the streams, up to the fault.

- In the two running cases the fault is the last beat of the errored fill,
  or lies in the 128 cycles before the TIMEOUT record's DONE_CYCLE. The pulse
  must have read a line of phase 2 or later before the fault, the same pulse
  of the run without the fault must read again after it and be written
  after it, and no real-time job of site 2 may be between ready and record
  over it. The watchdog counts from the end of the victim's touch, so the
  streams start 25,650 cycles after its last touch fill is issued, and the
  record must come 27,648 cycles after that issue plus at most 600 cycles
  for the touch's last fill and 128 for the record.
- In the suspended case the real-time window of site 2 is placed so that its
  job is ready 8 cycles after the refill of line 48 is issued, while the
  victim runs phase 11 from resident lines. The fill must be issued before
  that job is ready, and its last beat must come between W_EXH - 1 and 64
  (D) cycles before the real-time record, when the real-time pulse holds the
  correlator. The real-time job must be ready on the same cycle in both
  runs. In the run without the fault the victim's
  pulse must be written less than W_EXH - 64 cycles after the real-time
  record. A pulse abandoned or withdrawn and run again from its start would
  need W_EXH cycles after the real-time pulse's last MAC cycle, which is at
  most 64 cycles before that record, so the pulse was suspended and resumed.

Every run then checks the containment of the specification, sections 11.2
and 11.3:

- the job record carries TIMEOUT or POISONED with DONE 1 within 128 cycles
  of the errored fill, and no pulse record of the second or third pulse
  comes, ERR_CAUSE, IRQ_STATUS.ERR and FAULT are set and clear by writing
  ones, and STAT_PULSES of the victim counts no result of the aborted
  pulses,
- no template read of the victim is issued after the fault until its next
  job,
- once the sibling's job on the shared windows has ended, SEG_USED of site 1
  reads 0, and at the end every context is idle and SEG_FREE reads 256,
- after a poisoned fill the next job of the victim touches and fills each
  of its 64 lines once, as the model predicts for a cold context, and in
  every run without the fault it fills none,
- after the watchdog expiry the next job refills every evicted line that the
  aborted pulse had not requested before the job record, and no line that it
  had, because the expiry keeps the lines and installs the fills still on the
  bus (specification, sections 9.3 and 11.2). At least one of the kept lines
  must have come back after the record,
- the next job of the victim and the sibling's jobs give exact records,
  against the model, in both runs,
- every real-time job of site 2 in both runs completes as real-time within
  L_RT.

5. Stimulus
===========

A reference pulse is a Gaussian-windowed complex pulse with a quadratic phase,
a few samples wide at 2.88 GS/s. Each template phase p is the pulse delayed by
p/P samples and quantized to 12 bits. A captured pulse is the same shape,
widened or narrowed by up to 6 %, at a random fractional delay, carrier phase
and amplitude, with complex Gaussian noise for an SNR of 10 to 40 dB over the
window. Noise is added only around each pulse, so the stream is zero elsewhere
and the energy trigger fires on the leading edge of the pulse. The capture
threshold lies far above any noise E8 and below the weakest pulse. Every seed
is fixed.

6. Cover Points
===============

The cover points of the following table are reached by construction of their
tests, and a point counts as covered only when every check that depends on it
passes. A point marked unsure has a passing test whose stimulus was not
checked again to reach the point after the warm-before-run change. The cover
items of section 6.1 are counted from the coverage data.

===================================================  ===================  =======
Cover point                                          Test                 Status
===================================================  ===================  =======
every phase and many lags as the peak                accuracy             covered
coarse-fine fine group clamped at -32 and +16        edge                 covered
peak at -32 and +31 in both modes                    edge                 covered
all-zero window, all-zero template                   zero                 covered
Er of phase 0 zero in coarse-fine mode               zero                 covered
window starting at a negative sample index           reset                covered
completion ring wrap with phase bit flip             one_port             covered
descriptor intake stalled by a full context          throughput           covered
real-time job admitted and refused                   one_port             covered
job without pulse records                            one_port             covered
bad descriptor of each kind                          errors               covered
fill answered SLVERR and DECERR                      errors               covered
watchdog expiry                                      errors               covered
global reset in mid-traffic, first-cycle access      reset                covered
site reset in mid-traffic                            site_reset           covered
read data out of order and interleaved across IDs    four_ports           covered
TVALID gaps on the capture streams                   four_ports           covered
template and ring bases above 4 GiB                  one_port             covered
template swap while a pulse uses the old template    swap_job             covered
template swap during a prefetch                      swap_prefetch        covered
preemption in the middle of a fill                   preempt_fill         covered
window FIFO overrun (WINDOW_SKIPPED)                 cap_faults           covered
segment refused (CAP_DROP_NOSEG) and drain drop      cap_faults           covered
descriptor fetch and completion write errors         site_cpl_error       covered
completion write channel held for 10,000 cycles      cpl_stall            covered
site reset with lines, segments and a fill           site_lines           covered
two site resets at once                              site_pair            covered
real-time jobs on two to four sites                  rt_sites             covered
isolation with a flooding port                       isolation            covered
fairness over 10^6 cycles                            fair4_skewed_long    covered
real-time job behind a pulse stalled on slow fills   cold_single_slow     covered
real-time pulse behind an abandoned slot's misses    cold_neighbour_slow  covered
preemption on a shared template, ways full           cache_preempt        covered
template swap beside a sibling's copy                cache_swap_sibling   covered
sixteen copies of four templates resident            throughput_shared    covered
real-time and background copies of one template      isolation_shared     covered
===================================================  ===================  =======

6.1 Cover Items
---------------

The cover items of the following table are covergroups and cover properties
in bind modules under ``dv/cover``, bound to the units when the benches and
models are built with ``COVERAGE=1``. Each bin is an item of the test plan.
The covergroups are sampled from an ``always`` block at the clock edge, so
every bin sees the values that the unit itself sees at that edge.

======================  ==============  ========================================
Item                    Unit            Bins
======================  ==============  ========================================
``xcor_mode``           saw_xcor        a pulse dispatched in exhaustive and in
                                        coarse-fine mode, in each of the small,
                                        mid, default and large builds
``err_cause``           saw_fault       each ERR_CAUSE bit set (DESC_FETCH,
                                        CPL_WRITE, TIMEOUT, POISON, BAD_DESC)
``cpl_status``          saw_q           a job record of each status (OK,
                                        BAD_DESCRIPTOR, TIMEOUT, POISONED)
``fault_state``         saw_fault       each of the five states, each of the
                                        eight transitions, and a site reset
                                        request in each state
``tc_mshr``             saw_tc_mshr     zero to four busy miss registers, a
                                        merge, a poisoned fill, and a fill
                                        dropped by its swap mark
``rt_preempt``          saw_xcor_seq    a real-time preemption in each of the
                                        four lag groups of the main pass and in
                                        the fine pass
``rt_abandon``          saw_xcor_seq    a running pulse dropped by the
                                        scheduler's abandon
``site_reset``          saw_ctx         a site reset of each of sites 0 to 3
                                        while each other of them has an active
                                        job (12 bins)
``claim_fifo_full``     saw_ctx         a window refused by a full claim FIFO
``seg_quota_refusal``   saw_seg         an allocation refused at the site's
                                        quota
``seg_reserve_use``     saw_seg         an allocation from the site's unused
                                        reserve while every free segment is
                                        held for a reserve
``rings``               saw_q           a full descriptor ring, a full
                                        completion ring, and each consumer or
                                        producer index wrapping to 0
======================  ==============  ========================================

The runs that hit each bin are listed in section 9.2.

7. Running
==========

The tests are run by the commands of the following table.

==============================================  ==========================================
Command                                         Runs
==============================================  ==========================================
``python3 dv/model/saw_model.py --selftest``    model self-test
``make test-top``                               the CI set, in parallel
``make -f dv/top/top.mk default/accuracy``      one test
``make -f dv/top/top.mk extra``                 the single 2,000-pulse runs
``make -f dv/top/top.mk large/accuracy_total``  the total of the parts already run
==============================================  ==========================================

Each run leaves its scenario, ``run.log`` and ``records.txt`` in
``build/top/<build>/<test>/``. Every top-level run depends on the model
self-test, which runs once after each change of the model.

``make ci`` runs every step as its own make target, one step per usable core
by default (``CI_JOBS``). The longest steps start first: the mutant sample
and the quick proofs, then the isolation and fairness runs, the other
top-level runs of the large, default, mid and small builds, then the unit
benches, lint and elaboration. ``make signoff`` runs the same steps with the
long set, the extra set, every proof and every mutant, and
``make -f dv/top/top.mk long`` runs the long set alone. A top-level run waits only for the model of its
own build. The Verilator runtime is compiled once into ``build/runtime`` and
linked into every model and bench.

8. Results
==========

The results below were measured on the integrated design with
``make -f dv/top/top.mk`` on eight cores, and section 8.1 gives the time
of the CI set. The model self-test passes. The outcome of each run is given in
the following table.

====================  =======  ===================================================
Run                   Result   Measured
====================  =======  ===================================================
default/one_port      pass     80 checks
default/stats         pass     400 checks
default/four_ports    pass     255 checks, both real-time jobs without RT_OVERRUN
default/zero          pass     83 checks
default/registers     pass     336 checks
default/site_reset    pass     159 checks, site 1 reset took 94 cycles
default/edge          pass     110 checks
default/errors        pass     137 checks, watchdog record 2,172 cycles after the
                               last touch fill (2,048 to 2,280)
default/reset         pass     83 checks
default/throughput    pass     busy 99.9 % over the burst, target-rate jobs
                               94,171 cycles against a limit of 98,400, no drop
default/accuracy*     pass     2,016 pulses in the parts and 2,000 in the single
                               run, worst error 3.05e-5 (2^-15.0), lag and phase
                               exact
small/one_port        pass     83 checks, the seven-pulse real-time job admitted
small/accuracy        pass     2,000 pulses, worst error 3.05e-5 (2^-15.0)
mid/one_port          pass     82 checks, the six-pulse real-time job refused
mid/four_ports        pass     123 checks
mid/accuracy*         pass     2,000 pulses in the parts and 2,000 in the single
                               run, worst error 3.05e-5 (2^-15.0), lag and phase
                               exact
large/one_port        pass     78 checks, the two-pulse real-time job refused
large/four_ports      pass     458 checks, the admitted real-time job of site
                               2 without RT_OVERRUN and its 128 template lines
                               filled by its touch alone, 2,056 cycles from
                               ready to its job record, so an occupancy of at
                               most 2,011 and a margin of at least 37 cycles
                               against Q
large/site_reset      pass     157 checks
large/accuracy*       pass     2,048 pulses in the parts and 2,000 in the single
                               run, worst error 3.05e-5 (2^-15.0), lag and phase
                               exact
default/isolation     pass     1,482 checks, 120 real-time jobs, worst 454 cycles
                               over own work against 2,112, none abandoned
default/rt_sites      pass     701 checks, worst 1,592, 2,616 and 3,128 cycles
                               over own work with k of 1, 2 and 3
default/fair*         pass     shares within 0.37 % over 250,000 cycles, and
                               within 0.06 % over 10^6 cycles in the four
                               long runs (section 8.2)
preempt_*             pass     180 to 194 checks each, a refill of the preempted
                               copy open 114 to 136 cycles before the real-time
                               job is ready and 172 to 213 cycles after
swap_job              pass     68 checks
swap_prefetch         pass     234 checks
swap_rt_prefetch      pass     91 checks
cold_neighbour        pass     123 checks
cold_single_slow      pass     69 checks, real-time job 1,593 cycles against
                               3,648
cold_neighbour_slow   pass     201 checks, real-time job 1,628 cycles against
                               3,648, a neighbour refill open from 44 cycles
                               before it is ready to 1,483 after
rt_evict              pass     163 checks
rt_admit              pass     86 checks
cap_faults            pass     137 checks
ring_full             pass     70 checks
site_lines            pass     555 checks
site_pair             pass     496 checks
site_enable           pass     512 checks
site_abort            pass     546 checks, no record of another site later
                               than without the fault
site_desc_error       pass     486 checks
site_cpl_error        pass     471 checks
site_capture          pass     309 checks, streams started with every
                               template warm
site_halt_tready      pass     185 checks, TREADY as expected in each of
                               22,363 cycles on every port, each halted port
                               low 4 cycles after its error response, a beat
                               refused in 612 and 455 halted cycles, each
                               change after an enable write 3 cycles after its
                               accept and at most one after its response
site_ring_writes      pass     157 checks, 9 pairs of CQ_CONS writes refused,
                               one with two records unread
site_abort_rt         pass     521 checks, no record of another site later
                               than without the fault
dispatch_rt_wait      pass     185 checks, both stops, every job real-time,
                               worst 3,132 cycles from the enable against 3,648
dispatch_bg_pulse     pass     223 checks, each running pulse written 550 to
                               1,065 cycles before the enable, the sweep
                               passing from a job ready in the stop to one
                               dispatched before it
rt_room_return        pass     727 checks, occupancy after two pulses
                               bounded to 1,706 to 1,909 cycles, at least
                               1,548 at the third commit of the second run,
                               site 1 at most 536 and 512 cycles later than
                               without the third window (limit 576)
cache_preempt         pass     244 checks, each of the 64 evicted lines of the
                               preempted copy refilled once, at most one fill
                               per set, real-time job 577 cycles against 2,624
cache_swap_sibling    pass     78 checks, no sibling refill, real-time jobs
                               1,081 and 569 cycles against 3,136 and 2,624
throughput_shared     pass     773 checks, busy 99.9 % over 480 burst pulses,
                               no template fill in the burst, no dropped or
                               skipped window
isolation_shared      pass     1,487 checks, 120 real-time jobs, worst 454
                               cycles over own work against 2,112, none
                               abandoned
cpl_stall             pass     241 checks, with the record queue reservation
                               of saw_ctx holding off dispatch in the stall
                               (``make test-top-default-cpl_stall``). Before
                               it, ``a_record_room`` fired about 6,400 cycles
                               into the stall, and without assertions 16
                               records were lost and 8 written out of order
bad_device            pass     3,000 checks, every record of sites 0 to 2 at
                               most 8 cycles later than without the fault,
                               shares of the run with the fault within 0.41 %
                               over 250,576 cycles, 202 real-time jobs, worst
                               77 cycles over own work against 2,112
warm_swap_touch       pass     54 checks, the touch cut after 8 of 64 lines,
                               no old line read from the write on, 64 lines of
                               the rewritten buffer filled once
warm_all_cold         pass     518 checks, watchdog of 9,216 cycles, the last
                               context ready 16,068 and 16,055 cycles after the
                               activations, every job OK
warm_rt_idle          pass     210 checks, 2,105 and 3,127 cycles against 3,648,
                               571 against 2,624
warm_site_reset       pass     269 checks, ready 5,533 cycles after the job
                               was issued against 19,456, site 1 filling
                               62 lines during the touch and 194 after it
warm_swap_dispatch    pass     540 checks, 38 records of the new GEN at least
                               702 cycles after the last fill of its touch,
                               26 of the old GEN at most 1,075 cycles after
                               the write (1,184)
touch_poison          pass     135 checks, the touch stopped after 44 of 64
                               lines with none read twice, TIMEOUT 2,448 cycles
                               after the touch (2,048 to 2,510), the busy site
                               66 cycles later against 256, and 2,456 cycles
                               on the current RTL, where the run waits for
                               the job record before it times it
====================  =======  ===================================================

The rows from default/isolation on are the default build and were measured
in a clean-clone run of ``.ci/run``, except the fairness row and the rows
from site_abort_rt on, which were measured run by run
(``make test-top-default-<test>``), the four cache rows with the
context-skewed set index. The isolation, isolation_shared,
cold_neighbour_slow and rt_room_return rows were measured
run by run (``make test-top-<build>-<test>``) on the RTL with the restart
of the scheduler's hold count at every lag-group end. The large/four_ports,
default/four_ports, default/rt_sites and bad_device rows were measured run
by run on the current RTL, large/four_ports with the burst of its real-time
windows (section 4) and default/four_ports on its unchanged stimulus. The
site_abort, site_abort_rt and the last seven rows were measured again on the warm-before-run RTL, run by run, where site_abort
and site_abort_rt gave 546 and 521 checks with no record of another site
later than without the fault and the real-time jobs of site_abort_rt at most
1,679 cycles over their own work against 2,112.

The share check of bad_device counted the records of both of its runs
until it was limited to the records written after its mark, because the
cycle count restarts at the global reset between the runs. Its shares are
now those of the run with the fault alone.

The unit benches of the warm-before-run change were run again with these
rows. ``make test-unit-ctx`` passed 470,417 checks. Its cases take a context
cold on a global reset, a site reset, a site error, a poisoned fill and a
TMPL_BASE write, keep it warm across a watchdog expiry, and touch it on an
activation while cold and on every real-time acceptance. ``make
test-unit-tc`` passed 91,318 checks, with 67 touches taken and ended. While a
pulse ran, touches held at most one miss register and touches and prefetches
two, with the correlator empty touches held all four, and a fill took 36
cycles from issue to install on average and 433 at most over 5,831 fills.

The mid and large rows were measured run by run (``make -f dv/top/top.mk
build/test``), and the accuracy figures of the parted builds come from
build/accuracy_total. The throughput, throughput_shared, accuracy and
fairness rows were measured again on the warm-before-run RTL, run by run with
``make test-top-<build>-<test>``. The accuracy parts of the mid and large
builds with their totals (``make test-top-mid-accuracy_total``, ``make
test-top-large-accuracy_total``) and the single accuracy runs of the mid,
default and large builds (``make test-top-<build>-accuracy``) were then run
on the current RTL, and the accuracy rows give those figures. The large
accuracy runs are of the RTL before saw_ctx kept the offer of its active job
in a register.

8.1 CI Time
-----------

The CPU time of each group of CI steps is listed in the following table. It
was measured step by step on a clean copy of the design, on an eight-core
machine shared with other work, so that wall times were up to ten times longer
than the CPU times.

==================================  =====  ========  ===========================
Group                               Steps  CPU time  Longest step
==================================  =====  ========  ===========================
Verilator runtime                   1      17 s      17 s
top-level models                    4      560 s     large, 210 s
top-level runs, large               20     790 s     four_ports, 114 s
top-level runs, default             19     310 s     throughput, 34 s
top-level runs, mid                 11     140 s     each accuracy part, 17 s
top-level runs, small               2      33 s      accuracy, 30 s
unit benches                        23     920 s     xnorm and ctx, 70 s
mutants                             1      2,000 s   43 rows, M16 proof, 227 s
lint and elab                       2      110 s     elab, 80 s
==================================  =====  ========  ===========================

The table was measured on the plain build before the proofs, the path check
and the coverage build joined CI, and its total is about 4,900 s. The whole
CI of ``.ci/run``, from a clean clone with an empty HOME and with the
simulations built with coverage, the proofs, the path check and the coverage
report, took 8,655 s of CPU time (144 minutes) and 19 minutes 27 seconds on
eight cores with nothing else running, and 9,401 s (157 minutes) with a
layout beside it. Of that, the proofs took about 1,530 s. The mutant figure of the table was measured with ``make
mutants`` on the 43 rows of the mutant table, two at a time and with an empty
compiler cache, as section 6.4 of the mutant table document gives. Sharing the runtime saves about 13 s per model and
bench, and the cache about half of each mutant build. Every accuracy pulse
count of section 4.1 fits in CI. The accuracy stimulus already keeps the
correlator about 85 % busy, so it was not packed tighter.

8.2 Isolation and Fairness Runs
-------------------------------

The isolation and real-time site runs were measured one at a time with
``make -f dv/top/top.mk <build>/<test>``, at most two at once on the shared
eight-core machine, after the template placement of section 4.2, and their
time is the CPU time of the whole make command. The fairness runs were
measured again on the warm-before-run RTL with the streams started warm
(section 4.2), with ``make test-top-<build>-<test>``, two runs at once on
four cores that other work shared, and their time is the wall time of the
simulation. The fairness runs of the mid and large builds and the _long
runs of the extra set were then measured on the current RTL in the same
way, two at once on the eight-core machine at a load of 12 to 23, and their
rows give those figures. The results are given in the following table.

===========================  ======  ============================================  ========
Run                          Result  Measured                                      Time
===========================  ======  ============================================  ========
large/isolation              pass    1,493 checks, 120 real-time jobs, worst 91    229 s
                                     cycles over own work against 2,112, 116
                                     preemptions within their remaining work
large/rt_sites               pass    642 checks, worst 1,080, 2,097 and 3,093      84 s
                                     cycles over own work with k of 1, 2 and 3,
                                     streams started with every template warm
large/fair_equal             pass    803 checks, worst share error 0.00 %          131 s
large/fair_skewed            pass    756 checks, worst share error 0.24 %          119 s
mid/fair_equal               pass    1,384 checks, worst share error 0.15 %        139 s
mid/fair_skewed              pass    1,355 checks, worst share error 0.26 %        146 s
mid/fair_skewed_long         pass    4,353 checks, worst share error 0.00 % over   319 s
                                     1,007,618 cycles, with the visit rule of
                                     section 8.4
default/fair4_skewed_long    pass    3,804 checks, worst share error 0.00 % over   547 s
                                     1,015,830 cycles
default/bad_device_long      pass    10,288 checks, worst share error 0.21 % over  251 s
                                     1,001,789 cycles, every record of sites 0
                                     to 2 at most 1 cycle later than without the
                                     fault, 738 real-time jobs, worst 75 cycles
                                     over own work against 2,112
default/isolation            pass    1,490 checks, 120 real-time jobs, worst 454   128 s
                                     cycles over own work against 2,112, 116
                                     preemptions within their remaining work
default/isolation_shared     pass    1,487 checks, worst 454 cycles over own work  133 s
default/rt_sites             pass    701 checks, worst 1,592, 2,616 and 3,128      36 s
                                     cycles over own work with k of 1, 2 and 3
default/fair3_equal          pass    1,320 checks, worst share error 0.00 %        96 s
default/fair3_skewed         pass    1,308 checks, worst share error 0.37 %        116 s
default/fair4_equal          pass    1,366 checks, worst share error 0.00 %        125 s
default/fair4_skewed         pass    1,354 checks, worst share error 0.17 %        101 s
default/fair3_equal_long     pass    3,764 checks, worst share error 0.00 % over   417 s
                                     1,001,465 cycles
default/fair3_skewed_long    pass    3,770 checks, worst share error 0.06 % over   472 s
                                     1,007,606 cycles
default/fair4_equal_long     pass    3,828 checks, worst share error 0.00 % over   322 s
                                     1,001,514 cycles
large/fair_equal_long        pass    2,604 checks, worst share error 0.00 % over   509 s
                                     1,003,545 cycles
large/fair_skewed_long       pass    2,635 checks, worst share error 0.00 % over   442 s
                                     1,015,817 cycles
===========================  ======  ============================================  ========

The isolation rows were measured again with ``make test-top-<build>-<test>``
on the RTL with the restart of the scheduler's hold count at every lag-group
end and the streams started warm (section 4.2). On that RTL mid/fair_skewed
(0.26 %), default/fair4_skewed (0.17 %), default/fair4_equal (0.00 %) and
default/throughput (busy 99.9 %) gave the figures of the table again. The
rt_sites rows were measured on the current RTL with the streams started once
every template had been filled (section 4.2). In the large build the last
touch fill came at cycle 14,002 and the streams started at cycle 14,416,
whereas the fixed wait of 8,000 cycles started them while the touches still
ran. The worst latencies equal those of the last run with the fixed wait,
and each run has eight more checks, its fill waits.
default/bad_device_long was measured on the current RTL with ``make
test-top-default-bad_device_long``, and its time is the CPU time of the
whole make command. Its simulation took 358 s of wall time and the command
372 s, at a machine load of about 20. The runs
shared two cores with other work, so their CPU times vary with its load, and
the earlier large/isolation run took 69 s and 96 s. The limits of
the large rt_sites run are 2,112, 4,160 and 6,208 cycles, as in the default
build.

8.3 Skipped Windows in the Long Share Runs
------------------------------------------

When the fairness runs started their streams as soon as the jobs had been
accepted, the four contexts of a site became ready in turn, because each is
touched before it may run and a site has one touch walk. In
default/fair4_skewed_long, context 3 of site 0 wrote its first record after
13 records of context 0, and in mid/fair_skewed_long context 3 of site 0
started 12 windows behind context 0. The site's pulses are then shared
equally among its contexts, so the late contexts stayed behind, and the
windows, which arrive about 1.5 % faster than the share serves them, filled
their 16-entry claim FIFOs. About 900,000 cycles into the default run one
window was skipped (CTX_OVERRUN read 1), the records of context 3 from SEQ
0xE7 on were one window late and its job ended one pulse short. In the mid
run contexts 2 and 3 skipped windows in the same way, and 716 checks failed,
the share check of section 8.4 among them. The 250,000-cycle runs ended
before the backlog filled a FIFO.

The stimulus, which assumed that every context starts at once, was at fault.
The streams now start once every template of the run has been filled
(section 4.2), and in both long runs the four contexts of site 0 then write
their first records within 3,100 cycles of one another and take turns in
strict round robin for the whole run. Neither run skips a window, and every
record check passes. The same change moves the start of the streams of the
250,000-cycle runs, so those runs were measured again (section 8.2).

The large _long runs, whose results had not been recorded, then failed their
record checks (865 and 975 failed) with shares within 0.00 %. One or two of
the first six windows of ports 1 to 5 were missing, because seven ports
writing 16-row windows 40 beats apart exceed the window buffer's one row a
cycle, and the specification lets such windows be dropped with
CAP_DROP_DRAIN. This too was the stimulus's fault. The first windows are now
spaced for the ports in use (section 4.2), which changes large/fair_equal as
well, and the three runs pass. The generated stimulus of every other
fairness run is the same as before that change.

8.4 Share of the Flooding Port in mid/fair_skewed_long
------------------------------------------------------

mid/fair_skewed_long failed on the share of the flooding port until the visit
rule of the specification, section 8.2, was stated and the scheduler made to
follow it. The case is given in the following table.

===========  ====================================================================
Item         Content
===========  ====================================================================
Stimulus     mid build (W_EXH = 384), weights 248 (site 0) and 8 (port 1, the
             flooding port), site 0 backlogged on four contexts with exhaustive
             pulses, port 1 flooding with two background jobs, span of
             10^6 cycles after a warm-up of 100,000
Expected     port 1 gains 64 cycles of credit per visit and site 0 gains
             1,984, so with both backlogged port 1 runs exactly one pulse in
             32 (``share_order()`` of the model, checked by its self-test)
Seen before  85 pulses of port 1 and 2,550 of site 0 over 1,011,810 cycles,
             a share error of 3.23 % for port 1. Port 1 ran one pulse after
             every 30 pulses of site 0, that is one in 31
Seen now     82 pulses of port 1 and 2,542 of site 0 over 1,007,618
             cycles, a share error of 0.00 % for both, 4,353 checks passed
             on the current RTL (``make test-top-mid-fair_skewed_long``)
===========  ====================================================================

Site 0 chooses its next pulse while the one before it runs, so its projected
deficit is spent while part of its deficit is still to be charged. The turn
then passes to port 1, which needs six visits to run a pulse, and straight
back to site 0 with that pulse still running. The scheduler tested the
deficit alone for the one-credit cap of the visit, found it positive and set
it to one credit, so site 0 lost the credit that its running pulse had not
yet been charged. A variant of ``share_order()`` with that test gives the
one-in-31 order and the 3.23 % of the run.

The visit now tests the projected deficit when the turn comes from a site
whose credit is below W_EXH and that has background work ready, and the
deficit alone otherwise. The deficit test is kept for a site that is visited
again while the others are idle, because with the projected test such a site
would dispatch its next pulse at the start of the running one and a site that
becomes ready would wait for both (``test_alone_then_backlogged`` of the
scheduler bench). With every credit at least W_EXH the two tests agree, so
the wait-bound proofs, whose weights are all that large, are unchanged
(formal verification document, section 4). ``make formal-sched_wait.sites2``
passed again on the new RTL in 658 s of CPU time, and the other scheduler
proofs were not run on it. ``share_order()`` follows the
rule. ``make test-unit-sched`` checks it with weights 232, 8, 8 and 8 over
10^6 cycles (the skipped case), against the reference round robin of the
bench. The case passes with share errors of 0.01 % and -0.06 %, and with the
former test it fails on the share of site 1 (13.29 % over).

A site with a credit below W_EXH waits for several visits of its own, and
T_wait now counts them (specification, section 8.4). The wait checker of the
scheduler bench applies the bound to every weight, and the share cases check
the longest wait of every site against it. The bound is proved for weights
0 to 3 on two sites and for weights 0 and 1 on two and three sites (formal
verification document, section 4.7).

8.5 Aborts in the Correlator
----------------------------

The runs of section 4.4 were measured run by run with
``make test-top-default-<test>`` on the current RTL. Each takes about 12 s
of wall time on one core. Their outcome is given in the following table.

========================  =======  =================================================
Run                       Result   Measured
========================  =======  =================================================
abort_running_watchdog    pass     587 checks. Record 28,258 cycles after the
                                   last touch fill (27,648 to 28,376), fault
                                   window 2,480 to 2,608 cycles after the
                                   streams start, phase 13 refills issued at
                                   2,263, and without the fault a read at 2,806
                                   and the pulse written at 3,997. Of the 16
                                   evicted lines, 8 requested before the record
                                   (4 of them back after it) and not filled
                                   again, and 8 refilled by the next job. The
                                   other sites at most 3 cycles later,
                                   real-time jobs at most 72 cycles over their
                                   own work
abort_running_fill_error  pass     563 checks, errored fill back 2,785 cycles
                                   after the streams start and the record 84
                                   cycles later, the other sites at most 0 cycles
                                   later, the next job's touch filling 64 lines,
                                   real-time jobs at most 69 cycles over their
                                   own work
abort_suspended_poison    pass     563 checks. Refill of line 48 issued at
                                   1,708, real-time job ready at 1,716 in both
                                   runs and written at 2,298, errored fill
                                   back at 1,982 and the job record at 2,065,
                                   and without the fault the victim's pulse
                                   written 175 cycles after the real-time
                                   record. The other sites at most 0 cycles
                                   later (sites 0 and 3 up to 152 cycles
                                   earlier), real-time jobs at most 70 cycles
                                   over their own work
========================  =======  =================================================

The first run of abort_running_watchdog failed 4 checks. The refills of
lines 52 to 55 were on the template bus when the watchdog expired (issued at
cycles 31,427 to 31,433, last beats at 31,947 to 31,959, job record at
31,778) and were installed afterwards, where the specification, section 9.3,
then discarded every fill of an aborted job. Section 11.2 keeps the lines of a
job that ends by its watchdog, because they hold the context's valid
template, so section 9.3 now installs such fills and discards only those of
a poisoned job, a site reset or a swap. The check was changed to that rule,
and the run passes.

abort_suspended_poison failed in its first run, which is given in the
following table.

===========  ====================================================================
Item         Content
===========  ====================================================================
Stimulus     a poisoned refill of a background pulse of site 1 suspended by a
             real-time pulse of site 2, with backlogged sibling pulses of
             site 1 and single-pulse jobs on sites 0 and 3
Expected     no other site loses more than one lag group of correlator time
             to a job abort (specification, section 11.3)
Seen         counted from the offer of the real-time record on the ring
             master, site 1 offers its sibling's pulse records after 512 and
             1,024 cycles and site 3 its record after 1,536, against the
             resumed pulse after 152, the job's third pulse after 664 and
             site 3 after 1,176 without the fault, so the record of site 3
             comes 360 cycles later
Cause        when the abort dropped the suspended pulse, no other pulse of
             site 1 was in flight, so the scheduler cleared the site's work
             not yet charged (640 cycles, the unrun part of the pulse and the
             work of a sibling pulse evicted earlier for the real-time pulse)
             and the projected deficit of site 1 rose by as much. The turn,
             which came back to site 1 every few cycles while no other site
             had background work, then found credit for a second sibling pulse
Fix          the work not yet charged of a site whose aborted job had pulses
             in flight is kept and charged one cycle at a time while the site
             has no pulse in flight (specification, section 8.2). Charging it
             to the deficit at once left site 3 360 cycles late as well,
             because the next visit found the deficit of site 1 below zero
             and added a full credit, where the run without the fault found
             it positive and only capped it
===========  ====================================================================

With the fix the run passes, as the table of results shows, and it is no
longer a listed known failure. The scheduler bench (``make test-unit-sched``)
checks the rule in every cycle against its ledger.

9. Coverage
===========

Code coverage is collected by Verilator from the runs of the CI, long and
extra sets. With ``COVERAGE=1``, the Makefile and ``dv/top/top.mk`` build
every unit bench and top-level model with line, branch, expression and user
coverage, and the unit benches with toggle coverage as well. The instrumented binaries are placed in
``obj-cov`` beside the plain ones and link a runtime of their own
(``build/runtime-cov``). The testbench files are kept out of code coverage by
``dv/cover/saw_cov.vlt``, and the bind modules of section 6.1 are compiled in.
Each run leaves its ``coverage.dat`` in its run folder. The mutant builds stay
plain when ``COVERAGE=1`` is given to ``make ci``.

9.1 Report
----------

``make coverage`` runs the unit benches and top-level runs of the three sets with
``COVERAGE=1`` and then ``make coverage-report``. The report merges the data
with verilator_coverage into ``build/coverage/merged.dat``, lists every point
that no run hit in ``build/coverage/uncovered.txt``, prints the figures of
each unit and the count of each cover bin with the runs that hit it, and ends
with a line ``coverage: N passed, M failed``. It fails in the following cases:

- a run of the set did not pass or left no coverage data, or a unit has no
  coverage data,
- a line of the merged data cannot be parsed,
- a unit is below 90 % of its line points or of its branch points,
- an exclusion matches no point that was missed,
- a cover bin of section 6.1 is never hit, or an item is missing from the
  data or absent from the table.

A run listed in ``dv/known_failures.txt`` that fails is reported without
failing the check. Verilator writes the data only when a run ends with
``$finish``, so a failing run contributes no coverage. Covergroup results are
read from the data file, because ``get_coverage()`` returns 0 in Verilator.

Verilator places a line point on every block of statements and a branch
point on every arm of an ``if``, ``case`` or conditional operator. The points
of a file are merged over instances, builds and runs. A unit is the set of
files ``rtl/units/saw_<name>*.sv``, ``rtl/common`` is counted as a unit of its
own, and ``saw_top`` with the package as ``top``. Expression coverage is
reported with the figures and has no target. Toggle coverage is reported for
the ports (``i_`` and ``o_`` signals) of the unit modules and comes from the
unit benches only.

Points that no test can reach are excluded in ``dv/cover/exclusions.txt``,
each with its reason. A point is excluded by file, type and source text, so
that an exclusion follows its line when the file changes. A cover bin that
cannot be reached is excluded there by its name.

Verilator 5.052 does not count an ``if`` arm that leaves a function through
``return``, nor the expression term that selects it. A small model with a
three-way maximum shows the arm taken and its count at zero. Such an arm is
left in the figures as a miss and named in section 9.2.

9.2 Results
-----------

The figures of the following table were measured from one instrumented run
of every unit bench and every top-level run of the CI set, the steps of
``make coverage``, followed by ``make coverage-report``. The saw_tc and
saw_seg benches were run again after the cases named below were added. A
figure counts the points hit over the points of the unit that are not
excluded.

The set was run before three later changes: the prefetch hold of a running
pulse that has missed was dropped from saw_tc, the templates of the mid and
large fairness and isolation runs were placed anew (section 8.2), and the
correlator and normalizer bench stopped abandoning a context in the cycle its
pulse ends. Six steps failed then and left no data: default/site_lines,
mid/fair_equal, mid/fair_skewed, large/isolation, large/rt_sites and the
xnorm_small bench, besides the known failures site_abort and site_capture.
The top-level runs reported records of later windows than the model expects,
and the bench a result for a pulse that was not in flight. The plain build
failed default/site_lines, mid/fair_equal and xnorm_small with the same
records and counts. On the current design the instrumented saw_tc and
xnorm_small benches pass, and the saw_tc bench alone reaches 176 of 178 line
points (98.9 %) and 256 of 260 branch points (98.5 %) of saw_tc. The other
figures of the table have not been measured on the current design.

The measured figures are listed in the following table.

=======  ===============  ===============  ===========  ===========  ========
Unit     Line             Branch           Expression   Port toggle  Excluded
=======  ===============  ===============  ===========  ===========  ========
cap      65/65 100.0 %    106/106 100.0 %  100.0 %      90.8 %       0
common   12/12 100.0 %    32/32 100.0 %    90.7 %       99.1 %       0
ctx      58/58 100.0 %    122/122 100.0 %  73.9 %       74.7 %       0
fault    23/23 100.0 %    24/24 100.0 %    75.0 %       100.0 %      0
frac     43/43 100.0 %    76/76 100.0 %    99.4 %       99.3 %       0
norm     106/107 99.1 %   153/154 99.4 %   97.7 %       100.0 %      0
q        53/53 100.0 %    60/60 100.0 %    82.4 %       46.8 %       0
regs     146/146 100.0 %  68/68 100.0 %    91.9 %       95.0 %       0
sched    63/64 98.4 %     105/108 97.2 %   91.0 %       68.3 %       0
seg      51/51 100.0 %    98/98 100.0 %    97.1 %       96.7 %       0
stat     23/23 100.0 %    22/22 100.0 %    94.0 %       100.0 %      1 line
tc       168/168 100.0 %  249/250 99.6 %   93.3 %       74.1 %       4 lines
xcor     72/72 100.0 %    120/120 100.0 %  99.5 %       99.9 %       0
=======  ===============  ===============  ===========  ===========  ========

Every cover bin of section 6.1 was hit in that run except the displaced
pulse of ``rt_abandon``, which was then excluded as unreachable. That bin
has since been removed together with the displacement path of saw_xcor_seq
(microarchitecture document, section 3.4). The runs that hit each bin are
printed by the report. The points that no run hit are listed in the
following table.

=============================  ======  =========================================
Point                          Type    Reason
=============================  ======  =========================================
``saw_norm_side.sv`` line 41   line    the second arm of the three-way maximum,
and line 43                    branch  left through ``return``, which Verilator
                                       does not count (section 9.1)
``saw_tc_repl.sv`` line 48     branch  the site arm of ``flash_hit``, left
                                       through ``return``; the function block
                                       counts 178 x 1,024 more calls than its
                                       other arm, one per set and way of each
                                       site invalidate
=============================  ======  =========================================

Four points of ``saw_sched.sv`` that the set missed were reached by directed
cases of the scheduler bench, added after the run. They are listed in the
following table, with the cases that reach them on the current RTL.

===============================  ======================================  ======================
Point                            Reached by                              Case
===============================  ======================================  ======================
abandon of the job that holds    a waiting job passes its limit while a  test_rt_abandon_phase
the real-time turn               stalling job of another site still has
                                 pulses to dispatch
hold count at its limit in the   not reached, because the count now      none
cycle of an abandon              stops while dispatch is disabled,
                                 where test_rt_limit_disabled met it
pulse end of a context with no   the abandoned job's pulse ends before   test_rt_abandon_phase
pulse in flight                  the abandon reaches the correlator
real-time wait held              a real-time job ready while dispatch    test_rt_wait_disabled,
                                 is disabled                             test_rt_disabled_pair
===============================  ======================================  ======================

The sweep of ``test_rt_abandon_phase`` makes the second job ready one cycle
later on each pass, so that one pass meets the cycle named in the table. The
instrumented scheduler bench alone (``make test-unit-sched COVERAGE=1``)
reaches 65 of 66 line points and 104 of 108 branch points of saw_sched. It
leaves the hold count at its limit and the selection of a real-time job among
the background candidates of the site in turn, and the top-level runs of the
set were not measured again on this RTL.

The site invalidate sweep and the touch and swap cases of the template cache
bench (``tb_tc_races.svh``) were written for points that the CI set missed.
They reach the abort arms of the lookup decision stage for reads, replays
and touches, and the arms of the touch sequencer in ``saw_tc_maint.sv`` that
handle a swap while a touch waits and an invalidate while it stops. The
forwarded header read of the window buffer bench reaches the write-register
forward of ``saw_seg.sv``.

9.3 Cost
--------

The instrumented CI set took 4,622 s of CPU time, measured per step on an
eight-core machine shared with other work: 877 s for the 24 unit benches, 466
s for the four top-level models and 3,277 s for the 88 top-level runs, with
the runtime built once beside them. The same steps of the plain build were
measured for the steps of the following table, each from a cold compiler
cache.

==========================  ========  ============  =====
Step                        Plain     Instrumented  Ratio
==========================  ========  ============  =====
model, large build          99 s      160 s         1.6
large/four_ports            59 s      196 s         3.3
large/accuracy2             21 s      65 s          3.0
default/fair3_equal         36 s      62 s          1.7
default/site_lines          26 s      44 s          1.7
default/throughput          16 s      30 s          1.9
unit bench ctx              36 s      75 s          2.1
unit bench tc               53 s      88 s          1.7
unit bench seg              28 s      43 s          1.5
unit bench xnorm            29 s      46 s          1.6
==========================  ========  ============  =====

Runs of the large build cost about three times their plain time, because
their eight ports and 32 contexts raise the points counted in every cycle,
and the other runs, models and benches about 1.6 to 2.1 times. Scaled by
these ratios, the plain steps take about 2,200 s, so the instrumented set
costs about 2,400 s (40 minutes) of CPU time more than the plain one.

9.4 Continuous Integration
--------------------------

``make signoff`` runs every simulation once, instrumented, and closes with
``make coverage-report`` over the three sets.
``make ci`` instruments the unit benches alone (``COVERAGE=1`` with
``TOP_COVERAGE=0``) and closes with ``make coverage-unit-report``, which
makes the checks of section 9.1 over the unit-bench data. Lint, elaboration
and the mutants are not instrumented. Verilator writes no data for a run that stops on a
failure, so a failing step fails the report as well as the CI run, unless it
is a known failure.
