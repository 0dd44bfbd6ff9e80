=======================================
Sawyer-UWB Mutant Table
=======================================

1. Mutants
==========

A mutant is a deliberate test bug: one line of the RTL is changed, the change
is applied only to a copy of the sources under ``build/mutants``, and the test
named in its row is run on that copy. The design itself never carries a
mutant. A mutant is killed when its test fails, and a failure through the
testbench's cycle watchdog counts as a kill. A build error or a wall-clock
time-out is not a kill.

The first 30 mutants were shared across the twelve units in proportion to
their logic, and half of them are in control logic (state, enables, valid and
ready, next-state and counter updates). A unit's rows are drawn once, when its
own unit test first passes. Later draws add rows weighted to control logic in
the units with the most control (section 6). Each row names the unit's own
unit test, the unit test that exercises it (saw_frac is tested together with
saw_xcor), or the top-level test when the unit has none.

A mutant that no test can kill, because it does not change what the unit
does at its ports, is shown equivalent by a proof that finishes instead
(section 4). No row may carry a waiver, and ``make mutants`` fails when one
does.

2. Drawing
==========

``dv/mutants/draw_mutants.py`` lists the candidate lines of a unit. A candidate
holds logic and an operator from the list below, and is not a comment, a
declaration, a port list, a reset branch or an assertion. Lines are split into
control and datapath lines, and ``shuf`` picks from each group with a fixed
random source derived from the unit name and the number of rows already in
the table. With ``--control-weight W`` the two groups are drawn together
instead, and every control line enters the shuffle W times, so a control line
is W times as likely to be picked. ``--seed`` mixes a text into the random
source. The fault of a picked line is chosen from the applicable operators
of the following table with the same source.

===========  ================================================================
Operator     Change
===========  ================================================================
eq, ne       ``==`` and ``!=`` exchanged
lt, le       ``<`` becomes ``<=``, and a relational ``<=`` becomes ``<``
gt, ge       ``>`` becomes ``>=``, and ``>=`` becomes ``>``
land, lor    ``&&`` and ``||`` exchanged
and, or      ``&`` and ``|`` exchanged
xor          ``^`` becomes ``|``
add, sub     binary ``+`` and ``-`` exchanged
not          a ``!`` removed
const        a constant c becomes c ^ 1
cond         an ``if`` condition negated
reset        the right-hand side replaced by the register's reset value
===========  ================================================================

Range selects and width casts are never changed, because a fault there
usually fails to build. A reset branch ends at the ``end`` that closes its own
``begin``. Until the draw of M36 to M46 it ended at the first ``end``, so the
reset values after a loop in a reset branch could be drawn, as M45 was. The
table is kept in ``dv/mutants/mutants.csv`` and is committed before any run.
A row leaves it only when its mutant does not build
or its line is gone, and later draws only add rows. When edits move a line,
``run_mutants.py --relocate`` updates the line number of every row whose old
text is still found exactly once in its file.

3. Running
==========

``make mutants`` runs ``dv/mutants/run_mutants.py``. It first runs each named
test on an unchanged copy of the repository, because a test that already
fails cannot kill a mutant. Each mutant is then copied, checked against its
old text, changed and run. ``--jobs`` sets how many mutants run at once (4 by
default), and each build gets an equal share of the processor threads. The
Verilator runtime objects are compiled by the unchanged unit-test builds and
linked into every mutant build, because they do not depend on the design.

The script prints one line per mutant and the summary
``mutants: N killed, M survived, K not built, E proven equivalent, W waived``,
in which M counts only survivors without a waiver. It fails when a mutant
survives, does not build, or fails its proof, when a row carries a waiver,
when a test fails on the unchanged design, or when a line no longer holds its
old text. ``--ids`` and ``--units`` select rows, ``--skip`` leaves rows out,
``--threads`` sets the processor threads of each build, and ``--keep`` keeps
the copies for inspection. ``make mutants MUTANT_FLAGS="..."`` passes options
through, for example ``MUTANT_FLAGS="--jobs 2 --threads 1"`` on a shared
machine.

``make ci`` runs a fixed sample of the table with ``make mutants-ci``, the
rows listed as ``MUTANTS_CI`` in the Makefile. The sample holds, for each
unit, the first row of the table that a unit bench must kill, and the first
row of each kind of proof (M02 by eqy and M45 from reset), so no run result
chooses it. ``make signoff`` runs every row with ``make mutants``.

4. Equivalent Mutants
=====================

A row whose target is ``eqy:<module>`` is checked by eqy instead of a test.
The script builds a gold design from the copy with the row's change undone
and a gate design from the mutated copy, both read through ``read_slang``
with ``SYNTHESIS`` defined and the defines and file list of the unit's test,
with the named module as top. The file ``dv/mutants/eqy/<id>.eqy`` adds the
match and strategy sections. eqy must prove every partition for the row to
count as proven.

A row whose target is ``reset:<module>`` is proven from reset instead. Both
designs are flattened into one Yosys miter that asserts every output pair
equal, the miter is simulated through two reset cycles, and that state is the
initial state of an SBY proof with ABC PDR, with every input free afterwards,
reset included. Storage without a reset starts unconstrained and independent
in the two designs, so such storage can only make the proof fail. This mode
is for a mutant that differs from the design only in states that cannot be
reached from reset.

A proof may run on a reduced configuration of the same RTL, listed in
``dv/mutants/eqy/<id>.reduce``. Each line there is either
``define NAME VALUE``, which replaces a define of the unit's file list, or
``localparam FILE NAME VALUE``, which sets one package constant in both
designs. The constant must be declared exactly once in that file. The proofs
run on every ``make mutants``, and one row alone is proven with, for example::

   python3 dv/mutants/run_mutants.py --ids M02

The equivalent rows are listed in the following table.

====  ==================  ===============================================
Row   Proof               Reason the ports cannot see the change
====  ==================  ===============================================
M02   eqy, saw_norm_side  with ``a > b`` in place of ``a >= b``, equal
                          inputs a and b fall through to the choice between
                          b and c, which returns the same value, so the
                          three-way maximum is unchanged for every input
M16   eqy, saw_tc_lookup  the hit way is read only when a way hits (the
      with 8 sets and     access, the invalidate, the data read and the
      4 contexts          response), and the fetch lookup reads only
                          whether a way hits, so the default when no way
                          hits is never used
M43   eqy,                every field of the pulse is assigned after the
      saw_ctx_context     default, so the default never reaches the port
M45   reset, saw_fault    the invalidate wait flag only matters in FLUSH
                          after the request has been granted, and a grant
                          or a done sets it to the same value in both
                          designs, so its reset value is never seen
====  ==================  ===============================================

M02 is proven with every net paired by name and the SAT strategy, in about
one processor-minute. The full-size proof of M16 does not finish. It splits
into 74 partitions, and 73 of them, the data arrays among them, were proven
within 15 minutes of its start, but SAT ran out of time on the replacement
state of 1,024 lines, and PDR had not proven it 10 minutes later, when the
run was stopped. M16 is therefore proven on the same RTL with 8 sets in
place of 128 and 4 contexts in place of 16, so that the context skew still
fits the set index. Nothing in the hit-way logic depends on the number of
sets or contexts, and the eight ways are kept.

eqy pairs the nets of the two designs by name. A paired net is assumed equal
where a partition reads it and must be proven equal where a partition drives
it. An unpaired net is neither assumed nor proven and stays inside the
partition that reads it, so leaving a net unpaired can make a partition
larger but cannot hide a difference. The nets left unpaired in the proof of
M16 are listed in the following table.

===============================================  ==============================
Unpaired nets                                    Reason
===============================================  ==============================
``hit_way``, ``access_way``                      carry the changed default in
                                                 every cycle in which no way
                                                 hits
``u_repl.i_access_way``, ``u_repl.i_inval_way``  the same ways at the
                                                 replacement state
``u_repl.age_row_nxt``                           ages for the access way,
                                                 computed in every cycle and
                                                 written only on an access
``s3_nxt``, ``s3_r``, ``rsp_data``               the response stage takes the
                                                 hit way in every cycle, and
                                                 the way selects data only for
                                                 a response without error
``hit``, ``hit_vec``, ``access``, ``inval``      conditions that qualify the
                                                 way, kept in its partition
``install``, ``read_data``                       conditions that qualify the
                                                 way, kept in its partition
``data_en``, ``data_we``, ``data_addr``          second names of the data array
                                                 ports, which are paired under
                                                 their own names
``data_wdata``, ``data_rdata``                   second names of the data array
                                                 ports
other inputs of ``u_repl``                       second names of nets of the
                                                 lookup
===============================================  ==============================

Every other net is paired, among them every port, every pipeline register
but the response stage, every tag and data array with its ports and read
register, and every row of the valid bits, owners and ages of the
replacement state. The replacement arrays are mapped to one register per row
before the partitioning, because the rows of every set are read at once, as
read ports of one memory per array, and eqy pairs the read ports of a memory
by position. The two designs list those ports in different orders, so
without the mapping the valid bits and owners of one set were compared with
those of another, and the partition of the replacement state failed in its
first cycle. That failure, which appeared when the fetch lookup was added,
came from the port order and not from a difference between the designs.

The partitions are proven from an unknown start state, not from reset. SAT,
with a limit of 10 s for each partition, proves 62 of the 64 partitions,
among them the replacement state and the response register, and PDR proves
the outputs and the data arrays. The proof takes about three minutes on two
threads. The same configuration fails, as it must, when the response stage
is given way 7 in place of the hit way, in the partition of the response
register, and when the invalidate is given way 7, in the partition of the
replacement state. Both were run by hand on a copy.

M43 is proven at full size. SAT proves the small partitions within a 10 s
limit each, and PDR proves the job table partitions that SAT cannot. M45 is
proven from reset in a few seconds. The same proof without the reset state
fails, as do the proofs from reset of M30 and M31, which the fault bench
kills, so the miter does see a change at the ports.

5. Table
========

The mutants drawn so far are listed in the following table. Every row is a
deliberate test bug, applied only to a copy of the sources. The class column
gives control or datapath, and the target column gives the make target that
must kill the mutant, or the proof and the module on which the mutant is
proven equivalent.

.. csv-table::
   :file: ../dv/mutants/mutants.csv
   :header-rows: 1
   :widths: 4, 8, 18, 4, 6, 25, 25, 10, 8

6. Results
==========

6.1 Draws
---------

The shares of the first 30 rows follow the candidate line counts of the units
when those rows were drawn, 15 of them in control logic. The rows of saw_stat
and saw_fault were drawn and committed when their unit tests first passed,
before their first run. M17 replaces M01, whose line was removed from
saw_seg. After saw_seg was pipelined, the old text of M17 stood on three
lines, and the row was set by hand to the one that carries the original
update of the free-list read pointer. Rows M32 to M35 were drawn in saw_tc
with a control weight. Row M32 was set by hand to its line in the abort branch after later
edits left its old text on two lines of saw_tc_lookup. Row M25 was set by
hand to the same site clear of the consumer index when that index of
saw_q_fetch moved into next-state logic, where the statement reads
``cons_nxt[s] = '0;``, and it was run again on its new text.

Rows M36 to M45 were drawn in one commit, before their first run, in the five
units with the most control logic, split by their candidate line counts. The
commands were the following, in this order::

   python3 dv/mutants/draw_mutants.py draw saw_tc    --count 4 --control-weight 3 --seed closure
   python3 dv/mutants/draw_mutants.py draw saw_sched --count 2 --control-weight 3 --seed closure
   python3 dv/mutants/draw_mutants.py draw saw_seg   --count 1 --control-weight 3 --seed closure
   python3 dv/mutants/draw_mutants.py draw saw_ctx   --count 2 --control-weight 3 --seed closure
   python3 dv/mutants/draw_mutants.py draw saw_fault --count 1 --control-weight 3 --seed closure

Nine of the ten are in control logic. M39 gave ENT_READY the encoding of
ENT_ERROR and did not build, so it left the table, and M46 was drawn in saw_tc
in its place with the same command and a count of 1, and committed before its
run.

The rows that have left the table are listed in the following table. No row
was drawn in place of M13, M33, M36 or M37.

====  =========  ==============================================================
Row   Unit       Reason
====  =========  ==============================================================
M01   saw_seg    line removed from saw_seg
M15   saw_tc     line removed when the template lines became private to each
                 context
M39   saw_tc     does not build, because ENT_READY took the encoding of
                 ENT_ERROR
M13   saw_tc     line removed by the change to per-site touch walks in
                 saw_tc_maint (start of the single touch run)
M33   saw_tc     line removed by the change to per-site touch walks in
                 saw_tc_maint (fill set of the single touch run)
M36   saw_tc     line removed by the change to per-site touch walks in
                 saw_tc_maint (restart of a touch stopped by a swap)
M37   saw_tc     line removed by the change to per-site touch walks in
                 saw_tc_maint (line count of the single touch run)
====  =========  ==============================================================

6.2 Outcome
-----------

The last full run, ``make mutants`` on the merged tree before the per-site
touch walks of saw_tc, gave the results of the following table. Its saw_tc
rows include M13, M33, M36 and M37, which have left the table since (section
6.1). The runs made on the touch walks are given in section 6.5, and those on
the pulse switch change, the split of saw_ctx and saw_tc and the rows not yet
run on the warm-before-run RTL in sections 6.6 to 6.8.

==========  ====  ======  ======  ======  ========
Unit        Rows  Killed  Proven  Waived  Survived
==========  ====  ======  ======  ======  ========
saw_cap     2     2       0       0       0
saw_seg     2     2       0       0       0
saw_xcor    2     2       0       0       0
saw_frac    2     2       0       0       0
saw_norm    3     2       1       0       0
saw_tc      13    12      1       0       0
saw_ctx     6     5       1       0       0
saw_sched   4     4       0       0       0
saw_q       2     2       0       0       0
saw_regs    2     2       0       0       0
saw_stat    2     2       0       0       0
saw_fault   3     2       1       0       0
total       43    39      4       0       0
==========  ====  ======  ======  ======  ========

Every mutant built. The run printed
``mutants: 39 killed, 0 survived, 0 not built, 4 proven equivalent, 0 waived``.
The check that fails first for each killed row is listed in the following
table.

====  =====================================================================
Row   First failing check
====  =====================================================================
M03   tb_norm: a pulse result differs from the model
M04   tb_norm: a pulse result differs from the model
M05   tb_xcor: cycle watchdog
M06   tb_xcor: cycle watchdog
M07   tb_sched: the next-slot pulse is not evicted in the cycle the
      real-time job becomes ready
M08   tb_sched: real-time wait behind background work over its bound
M09   tb_cap: a header timestamp that is no expected trigger
M10   tb_cap: a header timestamp that is no expected trigger
M11   saw_tc_mshr assertion a_retire_resolving
M12   tb_tc: a hit, miss or fill event missing from the LRU trace
M13   tb_tc: a hit, miss or fill event missing from the LRU trace
M14   tb_tc: a purge removes a line of the template above it
M17   saw_seg assertion a_pop_from_list
M18   saw_ctx_context assertion a_fifo_no_overflow
M19   tb_ctx: the site is not drained, flushed and quiet after its reset
M20   tb_ctx: a claim count differs from the model
M21   tb_ctx: the job table refuses a good descriptor with an odd WATCHDOG
      field, and the model then finds a context given a third job
M22   tb_xcor: cycle watchdog
M23   saw_frac assertion a_roles_distinct
M24   tb_q: no completion credit for a site in reset
M25   tb_q: DQ_CONS is not 0 after a site reset
M26   tb_regs: a completion ring base differs from the written value
M27   tb_regs: the BUILD register differs from the build parameters
M28   saw_stat assertion a_res_payload
M29   saw_stat assertion a_outcomes
M30   tb_fault: a flush or invalidate request in RUN
M31   tb_fault: the invalidate request is not raised in the cycle the
      documented abort timing gives
M32   tb_tc: reads around a context invalidate answered out of order (a
      data mismatch on the invalidated context's stream)
M33   tb_tc: the second touch of a context does not finish
M34   tb_tc: a trace section does not finish
M35   saw_tc_order assertion a_issue_order
M36   tb_tc: a touch restarted after a swap misses a line of the new base
M37   tb_tc: a touch sequence does not finish
M38   tb_tc: a read returns the data of another line
M40   saw_sched_wait_sva assertion a_borrow_pending_held
M41   tb_sched: a blocking job is abandoned and demoted
M42   saw_seg_refs_sva assertion a_site_used
M44   tb_ctx: a record without a reservation
M46   tb_tc: data for a read that must fail
====  =====================================================================

6.3 Closed Survivors
--------------------

The first runs left M02, M07, M14, M16, M21 and M31 alive, and later runs
M32, M36, M43 and M45. Each was closed as follows.

* M07 delays the eviction of a background pulse from the next slot by one
  cycle when a real-time job becomes ready in the cycle after that pulse was
  dispatched. The scheduler test now makes a real-time job ready in exactly
  that cycle and requires the eviction in the same cycle.
* M14 starts the probe sequence of a purge at the last line index instead of
  0, so it invalidates one line past the template. The cache test now keeps
  the templates just below and just above a purged one resident and checks
  that none of their lines is fetched again.
* M21 treats bit 0 of the WATCHDOG field as reserved. The job table test now
  sets every descriptor bit alone on a good descriptor, except the upper
  pulse-count bits, and expects BAD_DESCRIPTOR exactly for the reserved bits.
* M31 only delays the abort that a site reset starts from HALTED by one
  cycle, and the first fault bench did not check the abort timing. The bench
  now checks the cycle of the first FLUSH cycle on every entry into ABORT
  against the state timing of the microarchitecture document, section 3.11.
* M32 loses a read of an invalidated context that reaches the decision stage
  behind a queued read of its stream, and answers twice one that reaches it
  with the stream empty. No earlier case put a read in the three cycles
  between the tag read and the decision when an invalidate landed. The cache
  test now sweeps the invalidate over 16 offsets, with and without a held
  older read, requires exactly one answer per read, and fails unless both
  kinds of read were seen in that window.
* M36 clears the restart of a touch stopped by a swap when the stop lasts more
  than one cycle, which it does only while touch lookups are in the pipeline,
  so the touch of the new template never runs. The cache test now swaps a
  touched context at 12 offsets from the start of its touch, requires every
  line of the new base to be fetched and none of the old one left, and fails
  unless some swap landed with lookups in flight. M36 has since left the
  table with the single touch run, and the swap check stays in the cache
  test.
* M02, M16, M43 and M45 are proven equivalent (section 4). The proof of M16
  failed for a time after the fetch lookup was added to ``saw_tc_lookup``,
  because eqy paired the read ports of the replacement arrays by position
  and so compared the rows of different sets. The fetch lookup reads whether
  a way hits but not which way, so the default has no new reader, and the
  proof passes with the arrays mapped to one register per row.

The new cache checks are kept in ``dv/unit/tc/tb_tc_mutant_checks.svh``.

6.4 Run Time
------------

``make mutants MUTANT_FLAGS="--jobs 2 --threads 1"`` on the merged tree, with
a compiler cache that started empty, took 2,000 processor-seconds (1,900 s
user and 98 s system) and 18 minutes 22 seconds on an eight-core machine
shared with other work. The 11 unchanged unit builds took the first 4
minutes. The M16 proof took 227 s on one thread, M43 114 s, M02 40 s and M45
2 s, and each mutant bench between 4 s and 86 s, most of it C++ compilation.

6.5 Runs on the Touch Walks
---------------------------

After the per-site touch walks, the warm and cold contexts and the template
base latched at dispatch were merged, every row was checked against the RTL
before any run. The rows whose lines moved kept their statements, and the
four rows whose lines were removed left the table (section 6.1). The CI
sample was then run with ``make mutants-ci JOBS=2
MUTANT_FLAGS="--jobs 2 --threads 2"``, and the moved rows with
``make mutants`` and ``--ids``, on two threads at a time. The results are
given in the following table.

====  =========================  ====  =============  ==========
Row   File                       Line  Run            Result
====  =========================  ====  =============  ==========
M02   saw_norm_side.sv           38    mutants-ci     proven
M03   saw_norm_peak.sv           190   mutants-ci     killed
M05   saw_xcor_seq.sv            389   mutants-ci     killed
M07   saw_sched.sv               422   mutants-ci     killed
M09   saw_cap_detect.sv          213   mutants-ci     killed
M11   saw_tc_mshr.sv             246   mutants-ci     killed
M17   saw_seg.sv                 594   mutants-ci     killed
M18   saw_ctx_context.sv         296   mutants-ci     killed
M22   saw_frac.sv                179   mutants-ci     killed
M24   saw_q_cpl.sv               323   mutants-ci     killed
M26   saw_regs_site.sv           365   mutants-ci     killed
M28   saw_stat.sv                183   mutants-ci     killed
M30   saw_fault.sv               131   mutants-ci     killed
M45   saw_fault.sv               196   mutants-ci     proven
M08   saw_sched.sv               412   --ids          killed
M12   saw_tc_lookup.sv           379   --ids          killed
M14   saw_tc_maint.sv            564   --ids          killed
M16   saw_tc_lookup.sv           244   --ids          proven
M19   saw_ctx_context.sv         377   --ids          killed
M20   saw_ctx.sv                 427   --ids          killed
M23   saw_frac.sv                291   --ids          killed
M32   saw_tc_lookup.sv           308   --ids          killed
M38   saw_tc.sv                  414   --ids          killed
M40   saw_sched.sv               713   --ids          killed
M41   saw_sched.sv               507   --ids          killed
M43   saw_ctx_context.sv         570   --ids          proven
M44   saw_ctx.sv                 624   --ids          killed
M46   saw_tc_mshr.sv             253   --ids          killed
====  =========================  ====  =============  ==========

The CI sample printed
``mutants: 12 killed, 0 survived, 0 not built, 2 proven equivalent, 0 waived``
and took 16 minutes on a shared machine, the last 5 of them alongside the
runs by ``--ids``. M43 was proven with the partition file of section 4
unchanged, in 348 s on one thread, and M16 with its partition and reduction
files unchanged, in 767 s on one thread, with all 64 partitions proven.

The other 11 rows (M04, M06, M10, M21, M25, M27, M29, M31, M34, M35 and M42),
whose lines did not move, were not run on this tree. They were run later,
after the change to the abandon hit of the correlator sequencer (section 6.8).

6.6 Runs on the Pulse Switch Change
-----------------------------------

The pulse switch of saw_xcor_seq no longer waits for an abandon that drops a
slot, which moved M05 to line 396 and M06 to line 346 with their statements
unchanged. Both were run with
``make mutants MUTANT_FLAGS='--ids M05 M06 --jobs 2'`` on the final RTL of the
change, and both were killed by ``test-unit-xcor``, in 158 s and 127 s on a
shared machine.

6.7 Runs on the Split of saw_ctx and saw_tc
-------------------------------------------

``saw_ctx`` and ``saw_tc`` were split into submodules without a change of
behaviour (microarchitecture document, section 1). Three rows moved with
their statements, and their old and new text is unchanged. They were run
with ``make mutants MUTANT_FLAGS="--ids M20 M44 --jobs 2 --threads 1
--timeout 3600"`` and ``make mutants MUTANT_FLAGS="--ids M38 --jobs 1
--threads 2 --timeout 3600"`` on a shared machine at a load of about 30,
so the times are not comparable with section 6.4. The results are given in
the following table.

====  =========================  ====  ==========  ========
Row   File                       Line  Result      Time
====  =========================  ====  ==========  ========
M20   saw_ctx.sv                 361   killed      405 s
M38   saw_tc.sv                  270   killed      856 s
M44   saw_ctx_record.sv          221   killed      393 s
====  =========================  ====  ==========  ========

Both baselines passed first. The other rows of the two units lie in files
that the split left alone, or in ``saw_ctx_pkg.sv`` on a line that did not
move (M21), and were not run on this tree.

6.8 Runs of the Rows Not Yet Run
--------------------------------

These runs were made on the tree before the changes of sections 6.6 and
6.7, whose moved rows were run again there. Before the
runs, each of the 11 rows not yet run was checked against the RTL, and each
still held its old text on its line, so no row moved and none left the
table. The 11 rows were run with the following command::

   taskset -c 0-3 make mutants JOBS=2 \
     MUTANT_FLAGS="--jobs 2 --threads 2 --ids M04 M06 M10 M21 M25 M27 M29 M31 M34 M35 M42"

Nine were killed. M34 and M35 reached the wall-clock limit of 900 s while
the cache bench was still being compiled, on a machine shared with other
work and without a compiler cache. A time-out is not a kill, so both were
run again with ``--timeout 3000`` added, and both were killed, in 839 s and
879 s. M05, M22 and M23 run on the correlator bench, which holds the changed
sequencer, and they had last been run before the change (section 6.5). They
were run again with ``--timeout 3000`` and ``--keep``, M05 together with
M04, M06 and M10 and then M22 and M23, so that the bench logs of the killed
copies could be read. The first failing check of each row was taken from
the bench log of its copy. The results are given in the following table, with the lines of that tree.

====  =========================  ====  ==========  =====================================
Row   File                       Line  Result      First failing check
====  =========================  ====  ==========  =====================================
M04   saw_norm_side.sv           94    killed      tb_norm: a pulse result differs
                                                   from the model
M05   saw_xcor_seq.sv            395   killed      tb_xcor: cycle watchdog
M06   saw_xcor_seq.sv            345   killed      tb_xcor: cycle watchdog
M10   saw_cap.sv                 113   killed      tb_cap: a header timestamp that is
                                                   no expected trigger
M21   saw_ctx_pkg.sv             38    killed      tb_ctx: a context given a third
                                                   job in the descriptor bit case
M22   saw_frac.sv                179   killed      tb_xcor: cycle watchdog
M23   saw_frac.sv                291   killed      saw_frac assertion a_roles_distinct
M25   saw_q_fetch.sv             155   killed      tb_q: DQ_CONS is not 0 after a
                                                   site reset
M27   saw_regs.sv                103   killed      tb_regs: the BUILD register differs
                                                   from the build parameters
M29   saw_stat.sv                78    killed      saw_stat assertion a_outcomes
M31   saw_fault.sv               171   killed      tb_fault: the invalidate request
                                                   is not raised in the cycle the
                                                   documented abort timing gives
M34   saw_tc_order.sv            138   killed      tb_tc: a trace section does not
                                                   finish
M35   saw_tc_order.sv            122   killed      saw_tc_order assertion
                                                   a_issue_order
M42   saw_seg.sv                 539   killed      saw_seg_refs_sva assertion
                                                   a_site_used
====  =========================  ====  ==========  =====================================

Every row fails first at the same check as in the last full run (section
6.2), so no row survived and no new test or proof was needed. With the runs
of section 6.5, every one of the 39 rows has now been run on the current
RTL, 35 killed and 4 proven equivalent. The figures of this section were
measured with ``make mutants`` and the options above, and a full
``make mutants`` has not been run on this tree.

6.9 Runs on the Running-Read Order
----------------------------------

The template cache gives reads of the running pulse precedence over installs,
replays and fetches of other slots (microarchitecture document, section 3.9).
The issue stage gained an input, which moved M38 from line 270 to line 271 of
``saw_tc.sv`` with its statement unchanged. The other rows of saw_tc lie in
files that the change left alone. M38 was run with
``make mutants MUTANT_FLAGS='--ids M38 --jobs 1'`` on a shared machine, after
its baseline passed, and was killed by ``test-unit-tc`` in 823 s.

6.10 Runs on the Removal of the Displacement Path
-------------------------------------------------

The displacement path of saw_xcor_seq was removed, together with the abandon
report that saw_xcor carried to the rewind of saw_ctx (microarchitecture
document, section 3.4). No row stood on a removed line, so no row left the
table. ``run_mutants.py --relocate`` moved three rows with their statements
unchanged: M05 from line 431 to line 426 and M06 from line 381 to line 376 of
``saw_xcor_seq.sv``, and M20 from line 366 to line 363 of ``saw_ctx.sv``.
They were run with
``make mutants MUTANT_FLAGS='--jobs 1 --threads 2 --ids M05 M06 M20'`` on a
shared machine, after the baselines of ``test-unit-xcor`` and
``test-unit-ctx`` had passed. The run printed
``mutants: 3 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``
and took 251 s of wall time. The results are given in the following table.

====  =========================  ====  ==========  ========  ==================
Row   File                       Line  Result      Time      Killed by
====  =========================  ====  ==========  ========  ==================
M05   saw_xcor_seq.sv            426   killed      43 s      ``test-unit-xcor``
M06   saw_xcor_seq.sv            376   killed      36 s      ``test-unit-xcor``
M20   saw_ctx.sv                 363   killed      55 s      ``test-unit-ctx``
====  =========================  ====  ==========  ========  ==================

The change also edited the correlator and job table benches, which kill
six rows whose lines did not move. Those rows were run with
``make mutants MUTANT_FLAGS='--jobs 1 --threads 2 --ids M18 M19 M21 M22 M23 M44'``
in the same way, and the run printed
``mutants: 6 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``
in 348 s of wall time. M18, M19, M21 and M44 were killed by
``test-unit-ctx``, and M22 and M23 by ``test-unit-xcor``. The other rows
lie in files that the change left alone, are killed by benches that it did
not edit or are proven, and were not run on this tree.

6.11 Runs on the Normalizer Slot Count
--------------------------------------

The per-slot tables of saw_norm are sized by XCOR_SLOTS, the slot count of
the correlator, and the unit gained an elaboration check and a slot-range
assertion in ``saw_norm.sv``. No row lies in that file, and no row of the
table moved (``run_mutants.py --relocate`` changed nothing). The three rows
of saw_norm were run again with
``make mutants MUTANT_FLAGS='--jobs 1 --threads 2 --ids M02 M03 M04'`` on a
shared machine, after their baseline passed. M02 was proven equivalent by
eqy in 52 s, and M03 and M04 were killed by ``test-unit-norm`` in 17 s and
14 s.

6.12 Runs on the Withdraw Report
--------------------------------

The correlator reports the mode of a withdrawn pulse with the withdraw, and
saw_sched refunds the work of that mode (microarchitecture document, section
3.4.1). The new output of saw_xcor_seq moved M05 and M06 down by one line,
and the changes of saw_sched moved M07 and M08 by one line and M40 and M41
by three, each with its statement unchanged, as ``run_mutants.py
--relocate`` found. The six rows were run with
``make mutants JOBS=2 MUTANT_FLAGS='--jobs 1 --ids M05 M06 M07 M08 M40 M41'``
on a shared machine at a load of about 20, after the baselines of
``test-unit-sched`` and ``test-unit-xcor`` had passed. The whole run took
456 s and printed
``mutants: 6 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``.
The results are given in the following table.

====  =========================  ====  ==========  ========
Row   File                       Line  Result      Time
====  =========================  ====  ==========  ========
M05   saw_xcor_seq.sv            432   killed      42 s
M06   saw_xcor_seq.sv            382   killed      30 s
M07   saw_sched.sv               429   killed      72 s
M08   saw_sched.sv               419   killed      73 s
M40   saw_sched.sv               801   killed      27 s
M41   saw_sched.sv               576   killed      68 s
====  =========================  ====  ==========  ========

The other rows lie in files that the change left alone and were not run on
this tree.

6.13 Runs on the Merged Tree
----------------------------

The changes of sections 6.10 to 6.12 were merged with an elaboration check
in ``saw_seg.sv``, which stops a build with more sites than the reserve sums
hold. ``run_mutants.py --relocate`` then moved M05 to line 427 and M06 to line
377 of ``saw_xcor_seq.sv``, M20 to line 363 of ``saw_ctx.sv`` and M42 to line
548 of ``saw_seg.sv``, and the old text of M17 stood on three lines of
``saw_seg.sv``, so its row was moved by hand to line 603, nine lines below
its old line 594, as the check moved every later line. The five rows were
run with ``make mutants MUTANT_FLAGS='--jobs 2 --ids M05 M06 M17 M20 M42'``
on a shared machine, after their baselines passed, and the run printed
``mutants: 5 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``.
The results are given in the following table.

====  =========================  ====  ==========  ========  ==================
Row   File                       Line  Result      Time      Killed by
====  =========================  ====  ==========  ========  ==================
M05   saw_xcor_seq.sv            427   killed      42 s      ``test-unit-xcor``
M06   saw_xcor_seq.sv            377   killed      30 s      ``test-unit-xcor``
M17   saw_seg.sv                 603   killed      19 s      ``test-unit-seg``
M20   saw_ctx.sv                 363   killed      38 s      ``test-unit-ctx``
M42   saw_seg.sv                 548   killed      17 s      ``test-unit-seg``
====  =========================  ====  ==========  ========  ==================

6.14 Runs on the Charge of an Aborted Job's Work
------------------------------------------------

saw_ctx reports whether an abandon ends an aborted job, and saw_sched keeps
and charges the pending work of such a job (microarchitecture document,
section 3.4.1). The new port and state moved M07, M08 and M41 of saw_sched
down by one line and M40 by 22, and the new declarations and report of
saw_ctx moved M20 by four, each with its statement unchanged, as
``run_mutants.py --relocate`` found. The five rows were run with
``make mutants MUTANT_FLAGS='--jobs 1 --ids M07 M08 M20 M40 M41'`` on a
shared machine at a load of about 9, after the baselines of
``test-unit-ctx`` and ``test-unit-sched`` had passed, and the run printed
``mutants: 5 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``.
The results are given in the following table.

====  =========================  ====  ==========  ========
Row   File                       Line  Result      Time
====  =========================  ====  ==========  ========
M07   saw_sched.sv               430   killed      46 s
M08   saw_sched.sv               420   killed      48 s
M20   saw_ctx.sv                 367   killed      9 s
M40   saw_sched.sv               823   killed      6 s
M41   saw_sched.sv               577   killed      66 s
====  =========================  ====  ==========  ========

The change also edited the job table bench, which kills M18, M19, M21 and
M44, whose lines did not move. Those rows were run in the same way with
``make mutants MUTANT_FLAGS='--jobs 1 --ids M18 M19 M21 M44'``, and the run
printed
``mutants: 4 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``,
each row killed by ``test-unit-ctx`` in 10 s to 38 s. The rows of files that
the change left alone were not run on this tree.

6.15 Runs on the Top-Level Findings
-----------------------------------

The repayment of passed-over sites and the real-time occupancy without
pulse switches moved M07, M08, M40 and M41 of saw_sched, the take report of
the statistics moved M20 of saw_ctx and M28 and M29 of saw_stat, and the
kept credit of a halted site moved M24 of saw_q_cpl, each with its statement
unchanged. The eight rows were run on the merged tree with
``make mutants MUTANT_FLAGS='--jobs 4 --ids M07 M08 M20 M24 M28 M29 M40 M41'``,
and the run printed
``mutants: 8 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``.
The results are given in the following table.

====  =========================  ====  ==========  ========
Row   File                       Line  Result      Time
====  =========================  ====  ==========  ========
M07   saw_sched.sv               436   killed      110 s
M08   saw_sched.sv               426   killed      107 s
M20   saw_ctx.sv                 369   killed      56 s
M24   saw_q_cpl.sv               328   killed      8 s
M28   saw_stat.sv                176   killed      6 s
M29   saw_stat.sv                81    killed      7 s
M40   saw_sched.sv               883   killed      39 s
M41   saw_sched.sv               630   killed      113 s
====  =========================  ====  ==========  ========

The room flags of saw_ctx_intake changed without moving a row, because no
row points into that file. The rows of files that these changes left alone
were not run on this tree.

6.16 Runs on the Completion Ring Write Checks
---------------------------------------------

The write checks of CQ_BASE, CQ_SIZE and CQ_CONS moved M26 of saw_regs_site
from line 365 to line 390, with its statement unchanged. The row was run with
``make mutants JOBS=2 MUTANT_FLAGS='--ids M26'``, and the run printed
``mutants: 1 killed, 0 survived, 0 not built, 0 proven equivalent, 0 waived``
after 59 s. No other row points into that file.

6.17 Runs on the Offer Copy of saw_ctx
--------------------------------------

The offer copy of the contexts moved M18 and M19 of saw_ctx_context to
lines 309 and 390 and M43 to line 593, M20 of saw_ctx to line 371 and M44 of
saw_ctx_record to line 222, each with its statement unchanged. The rows were
run with ``make mutants JOBS=2 MUTANT_FLAGS='--ids M18 M19 M20 M43 M44'``,
which printed ``mutants: 4 killed, 0 survived, 0 not built, 1 proven
equivalent, 0 waived``. M43 is proven equivalent with Yosys, as before,
because every field of the offer is written after the mutated default.
