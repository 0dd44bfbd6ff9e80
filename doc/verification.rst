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
``SelfishLru``               trace model of the template cache replacement
``rt_admitted()`` and others admission, L_RT, T_wait, credit and share
===========================  ====================================================

``SelfishLru(ways=8, sets=128, selfish=True)`` takes accesses as
``access(site, ctx, line_addr)`` and returns ``(hit, way, evicted)``, where
``line_addr`` is the byte address divided by 64, ``way`` is the hit or victim
way and ``evicted`` is the ``(site, line_addr)`` that was replaced, or None.
With ``selfish=False`` it is plain LRU. Invalidation by context, by site and by
template range is provided for the abort and swap cases.

The model checks itself with ``python3 dv/model/saw_model.py --selftest``. The
self-test compares the correlation with a direct sum, checks that a template
equal to the window gives RHO 0x8000 at lag 0 and phase 0, that delays of
-32 and +31 are flagged and fail, that invalid results report zeros, the tie
and side-lobe rules, the capture rules on hand-worked streams, the encodings,
LRU equivalence for one context against an independent LRU, the preemption
bound over 300 random preempted traces, and the scheduling limits of the
default build.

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
watchdog                  ends the run when its cycle budget is spent
========================  ======================================================

Each run ends with the line ``tb_top <test>: N passed, M failed`` and exits
nonzero on any failure. ``dv/top/check_top.py`` then reads the dumped records
and fails when its input is missing or cannot be parsed, when a pulse record
has no window, when RHO differs from the float64 rho by more than 2^-12, or
when the lag or phase differs from the float64 argmax.

4. Test Plan
============

The top-level tests are listed in the following table. Each runs in the
default build unless its name carries another build, and each is a make
target of ``dv/top/top.mk`` named build/test.

==================  ============================  ==================================  ==================
Test                Stimulus                      Checks                              Target
==================  ============================  ==================================  ==================
one_port            port 0, seven pulses, four    every record field, job records,    end to end
                    contexts in both modes, an    RT and RT_OVERRUN, interrupts,
                    admitted and a refused        capture counters, idle state
                    real-time job, a job without
                    pulse records
stats               as one_port                   the statistics registers of every   statistics
                                                  context
four_ports          every port, six pulses each,  every record field, ring wraps      end to end
                    TVALID gaps, memory           under backpressure
                    backpressure and interleaving
zero                a threshold of zero on a      invalid results with zero fields,   corner case
                    zero stream, zero template    skipped zero phases
                    phases
edge                pulses tuned to peak at -32   EDGE set and PASS clear at the      corner case
                    and +31 in both modes         edges, clear one lag inside
errors              bad descriptors, SLVERR and   BAD_DESCRIPTOR, POISONED and        containment
                    DECERR fills, a watchdog      TIMEOUT records, ERR_CAUSE, FAULT,
                    with no pulses                other sites unchanged
reset               global reset in mid-traffic,  quiet outputs in reset, the write,  reset rules
                    then a write, a read and a    read and beat in the first cycle
                    beat in the first cycle       served normally, samples counted
                                                  from the end of the reset
site_reset          site 1 reset while its        no record of its aborted jobs,      containment
                    pulses queue, then new jobs   registers and statistics at reset,
                                                  other sites exact
registers           register accesses only        reset values, field widths,         register map
                                                  SLVERR cases, template base halves
throughput          four ports at 2,400 cycles    no dropped window, bounded job      throughput
                    per pulse, then a 1,800-cycle latency, correlator busy at least
                    burst, warm cache             85 % over the burst
accuracy            2,000 pulses at 10 to 40 dB,  exact records, then rho within      accuracy
                    random delay, phase and       2^-12 of float64 and lag and
                    amplitude                     phase equal
==================  ============================  ==================================  ==================

The CI set runs every test above in the default build and one_port and
accuracy in the small build. In the default build the accuracy pulses run as
eight parts of 252 pulses (accuracy1 to accuracy8, 2,016 pulses in all) so
that they use eight cores. The single 2,000-pulse run and the large build run
outside CI (``make -f dv/top/top.mk extra``).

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

The cover points are reached by construction of the tests in the following
table. No covergroup collects them yet, so a point counts as covered only when
every check that depends on it passes.

===================================================  ===============  ===========
Cover point                                          Test             Status
===================================================  ===============  ===========
every phase and many lags as the peak                accuracy         covered
coarse-fine fine group clamped at -32 and +16        edge             covered
peak at -32 and +31 in both modes                    edge             covered
all-zero window, all-zero template                   zero             covered
Er of phase 0 zero in coarse-fine mode               zero             covered
window starting at a negative sample index           reset            covered
completion ring wrap with phase bit flip             one_port         covered
descriptor intake stalled by a full context          throughput       covered
real-time job admitted and refused                   one_port         covered
job without pulse records                            one_port         covered
bad descriptor of each kind                          errors           covered
fill answered SLVERR and DECERR                      errors           covered
watchdog expiry                                      errors           covered
global reset in mid-traffic, first-cycle access      reset            covered
site reset in mid-traffic                            site_reset       covered
read data out of order and interleaved across IDs    four_ports       covered
TVALID gaps on the capture streams                   four_ports       covered
template and ring bases above 4 GiB                  one_port         covered
template swap while a pulse uses the old template    none             not covered
preemption in the middle of a fill                   none             not covered
window FIFO overrun (WINDOW_SKIPPED)                 none             not covered
segment refused (CAP_DROP_NOSEG) and drain drop      none             not covered
descriptor fetch and completion write errors         none             not covered
isolation and fairness over 10^6 cycles              none             not covered
===================================================  ===============  ===========

7. Running
==========

The tests are run by the commands of the following table.

==============================================  ==========================================
Command                                         Runs
==============================================  ==========================================
``python3 dv/model/saw_model.py --selftest``    model self-test
``make test-top``                               the CI set, in parallel
``make -f dv/top/top.mk default/accuracy``      one test
``make -f dv/top/top.mk extra``                 the large-build runs
==============================================  ==========================================

Each run leaves its scenario, ``run.log`` and ``records.txt`` in
``build/top/<build>/<test>/``.

8. Results
==========

The results below were measured on the integrated design with
``make -f dv/top/top.mk`` on eight cores. The whole CI set took 7 minutes,
of which about 4 minutes build the default and small models. The model
self-test passes. The outcome of each run is given in the following table.

==================  =======  ===================================================
Run                 Result   Measured
==================  =======  ===================================================
default/one_port    pass     80 checks
default/stats       pass     400 checks
default/four_ports  pass     236 checks, both real-time jobs without RT_OVERRUN
default/zero        pass     83 checks
default/registers   pass     336 checks
default/site_reset  pass     158 checks, site 1 reset took 93 cycles
default/edge        pass     110 checks
default/errors      pass     watchdog record 2,125 cycles after activation
default/reset       pass     83 checks
default/throughput  pass     busy 99.9 % over the burst, target-rate jobs
                             94,171 cycles against a limit of 98,400, no drop
default/accuracy*   pass     2,016 pulses, worst error 3.05e-5 (2^-15.0), lag
                             and phase exact
small/one_port      pass     80 checks
small/accuracy      pass     2,000 pulses, worst error 3.05e-5 (2^-15.0)
==================  =======  ===================================================

The accuracy parts take about 90 seconds each under full load, and the single
2,000-pulse run of the default build takes about 5 minutes alone. The large
build was not run.
