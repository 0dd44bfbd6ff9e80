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

The table is sized for 30 mutants, shared across the twelve units in
proportion to their logic, and half of them are in control logic (state,
enables, valid and ready, next-state and counter updates). A unit's rows are
drawn once, when its own unit test first passes. Each row names the unit's own
unit test, the unit test that exercises it (saw_frac is tested together with
saw_xcor), or the top-level test when the unit has none.

A mutant that no test can kill, because it does not change what the unit
does at its ports, is shown equivalent with eqy instead (section 4). At most
two rows may carry a waiver with its reason.

2. Drawing
==========

``dv/mutants/draw_mutants.py`` lists the candidate lines of a unit. A candidate
holds logic and an operator from the list below, and is not a comment, a
declaration, a port list, a reset branch or an assertion. Lines are split into
control and datapath lines, and ``shuf`` picks from each group with a fixed
random source derived from the unit name and the number of rows already in
the table. The fault of a picked line is chosen from the applicable operators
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
usually fails to build. The table is kept in ``dv/mutants/mutants.csv`` and is
committed before any run. A row leaves it only when its mutant does not build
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
survives without a waiver, does not build, or fails its proof, when a test
fails on the unchanged design, or when a line no longer holds its old text.
``--ids`` and ``--units`` select rows, and ``--keep`` keeps the copies for
inspection.

4. Equivalent Mutants
=====================

A row whose target is ``eqy:<module>`` is checked by eqy instead of a test.
The script builds a gold design from the copy with the row's change undone
and a gate design from the mutated copy, both read through ``read_slang``
with ``SYNTHESIS`` defined and the defines and file list of the unit's test,
with the named module as top. The file ``dv/mutants/eqy/<id>.eqy`` adds the
match and strategy sections. eqy must prove every partition for the row to
count as proven. The proofs run on every ``make mutants``, and one row alone
is proven with, for example::

   python3 dv/mutants/run_mutants.py --ids M02

The equivalent rows are listed in the following table.

====  ==================  ===============================================
Row   Module              Reason the ports cannot see the change
====  ==================  ===============================================
M02   saw_norm_side       with ``a > b`` in place of ``a >= b``, equal
                          inputs a and b fall through to the choice between
                          b and c, which returns the same value, so the
                          three-way maximum is unchanged for every input
M16   saw_tc_lookup       the hit way is read only when a way hits (the
                          access, the invalidate, the data read and the
                          response), so its default when no way hits is
                          never used
====  ==================  ===============================================

M02 is proven with every net paired by name and the SAT strategy, in about
one processor-minute. M16 is waived instead, with the reason in its row. Its
eqy run on saw_tc_lookup has to leave the hit way, the access way and the way
field of the response register unpaired, because they carry the changed
default in cycles in which nothing reads them, and it has to map the owner
and age arrays to flops, because eqy compares a memory write port even when it
does not write. The replacement state of 1,024 lines then splits into
thousands of partitions, and the run was stopped after 15 minutes (14
processor-minutes) with most of them still unproven.

5. Table
========

The mutants drawn so far are listed in the following table. The class column
gives control or datapath, and the target column gives the make target that
must kill the mutant or the module on which eqy proves it equivalent.

.. csv-table::
   :file: ../dv/mutants/mutants.csv
   :header-rows: 1
   :widths: 4, 8, 18, 4, 6, 25, 25, 10, 8

6. Results
==========

The shares follow the candidate line counts of the units when the first rows
were drawn. saw_tc has 6 rows, saw_ctx 4, saw_norm 3, saw_cap, saw_xcor,
saw_frac, saw_sched, saw_q, saw_regs, saw_stat and saw_fault 2 each, and
saw_seg 1, which makes 30 rows, 15 of them in control logic. The rows of
saw_stat and saw_fault were drawn and committed when their unit tests first
passed, before their first run. Row M01 left the table because its line was
removed from saw_seg, and M17 replaces it. After saw_seg was pipelined, the old
text of M17 stood on three lines, and the row was set by hand to the one that
carries the original update of the free-list read pointer.

The last full run, the ``mutants`` step of ``make ci``, gave the results of
the following table.

==========  ====  ======  ======  ======  ========
Unit        Rows  Killed  Proven  Waived  Survived
==========  ====  ======  ======  ======  ========
saw_cap     2     2       0       0       0
saw_seg     1     1       0       0       0
saw_xcor    2     2       0       0       0
saw_frac    2     2       0       0       0
saw_norm    3     2       1       0       0
saw_tc      6     5       0       1       0
saw_ctx     4     4       0       0       0
saw_sched   2     2       0       0       0
saw_q       2     2       0       0       0
saw_regs    2     2       0       0       0
saw_stat    2     2       0       0       0
saw_fault   2     2       0       0       0
total       30    28      1       1       0
==========  ====  ======  ======  ======  ========

Every mutant built. The run printed
``mutants: 28 killed, 0 survived, 0 not built, 1 proven equivalent, 1 waived``.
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
M15   tb_tc: site clean reported with fills in flight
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
====  =====================================================================

The first runs left M02, M07, M14, M16, M21 and M31 alive, and each was
closed as follows.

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
* M02 is proven equivalent and M16 is waived (section 4).

In ``make ci`` on eight cores, with 4 mutants at a time and a compiler cache,
the mutants step took 344 seconds. Nearly all of it is the C++ compilation of
the 29 mutant builds and the 11 unchanged builds, and the M02 proof takes
about one minute of it. Without the compiler cache an earlier run of 26 rows
took 2,210 processor-seconds.
