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
unit test, or the top-level test when the unit has none.

2. Drawing
==========

``dv/mutants/draw_mutants.py`` lists the candidate lines of a unit. A candidate
holds logic and an operator from the list below, and is not a comment, a
declaration, a port list or an assertion. Lines are split into control and
datapath lines, and ``shuf`` picks from each group with a fixed random source
derived from the unit name and the number of rows already in the table. The fault of a picked line is chosen from the
applicable operators of the following table with the same source.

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
or its line is gone, and later draws only add rows. A surviving mutant gets a
new test or is shown equivalent, and at most two rows carry a waiver with its
reason.

3. Running
==========

``make mutants`` runs ``dv/mutants/run_mutants.py``. It first runs each named
test on an unchanged copy, because a test that already fails cannot kill a
mutant. Each mutant is then copied, checked against its old text, changed and
run. The script prints one line per mutant and the summary
``mutants: N killed, M survived, K not built``, and it fails when a mutant
survives without a waiver, a test fails on the unchanged design, or a line no
longer holds its old text.

4. Table
========

The mutants drawn so far are listed in the following table. The class column
gives control or datapath, and the target column gives the make target that
must kill the mutant.

.. csv-table::
   :file: ../dv/mutants/mutants.csv
   :header-rows: 1
   :widths: 4, 8, 18, 4, 6, 25, 25, 10, 8

5. Results
==========

The shares follow the candidate line counts of the units. saw_tc has 6 rows,
saw_ctx 4, saw_norm 3, and saw_cap, saw_xcor, saw_frac, saw_sched, saw_q,
saw_regs, saw_stat and saw_fault 2 each, and saw_seg 1. The rows drawn so far
gave the results of the following table.

==========  ====  ======  ========  ==========================================
Unit        Rows  Killed  Survived  Survivors
==========  ====  ======  ========  ==========================================
saw_cap     2     2       0
saw_seg     1     1       0
saw_xcor    2     2       0
saw_norm    3     2       1         M02
saw_tc      6     4       2         M14, M16
saw_ctx     4     3       1         M21
saw_sched   2     1       1         M07
==========  ====  ======  ========  ==========================================

Every mutant built. Row M01 left the table because its line was removed from
saw_seg, and M17 replaces it. The survivors are open: each needs a new test or
a proof of equivalence, and none is waived. No rows are drawn yet for saw_regs,
whose unit test did not build, for saw_frac and saw_q, which have no unit test
of their own while the top-level test fails, or for saw_stat and saw_fault,
which are not built.
