[tasks]
lemma
state
order
link
back0
back1
back2
back3
back4
back5
back6
back7
prove4

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
# Each task asserts some of the properties and assumes that all of them held
# in the cycle before, so together the tasks are one induction. The lemmas
# are derived from the other properties of the same cycle. The back links
# are proved one way per task, which is faster than all at once.
lemma: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G DERIVE=1 -G GOALS=2048 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
state: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=743 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
order: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=264 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
link: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=16 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back0: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=1 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back1: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=2 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back2: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=4 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back3: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=8 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back4: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=16 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back5: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=32 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back6: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=64 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
back7: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 -G SPLIT=1 -G GOALS=1024 -G WAYS=128 saw_pkg.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
# The four-way proof asserts every property in one induction. It reads the
# unchanged unit against a copy of the package with the ways reduced, and the
# copy is checked.
prove4: !sed -E -e 's/(TC_WAYS +=) 8;/\1 4;/' -e 's/(TC_WAY_W +=) 3;/\1 2;/' saw_pkg.sv > saw_pkg_way4.sv
prove4: !grep -Eq 'TC_WAYS += 4;' saw_pkg_way4.sv
prove4: !grep -Eq 'TC_WAY_W += 2;' saw_pkg_way4.sv
prove4: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=32 -D SAW_NUM_PHASES=4 saw_pkg_way4.sv saw_tc_pkg.sv saw_tc_repl.sv saw_fv_tc_preempt.sv --top saw_fv_tc_preempt
prep -flatten -top saw_fv_tc_preempt
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/units/saw_tc_pkg.sv
rtl/units/saw_tc_repl.sv
formal/tc_preempt/saw_fv_tc_preempt.sv
