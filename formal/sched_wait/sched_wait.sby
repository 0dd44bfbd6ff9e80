[tasks]
sites2
sites2_alone
sites2_drops
sites2_weights
sites2_light
sites3_light
sites2_full_bmc
steady2
steady3
steady4
borrow2
borrow2_induct
borrow2_cover

[options]
sites2: mode prove
sites2: depth 90
sites2_alone: mode prove
sites2_alone: depth 90
sites2_drops: mode prove
sites2_drops: depth 90
sites2_weights: mode prove
sites2_weights: depth 90
sites2_light: mode prove
sites2_light: depth 106
sites3_light: mode prove
sites3_light: depth 106
sites2_full_bmc: mode bmc
sites2_full_bmc: depth 100
steady2: mode prove
steady2: depth 90
steady3: mode prove
steady3: depth 90
steady4: mode prove
steady4: depth 106
borrow2: mode bmc
borrow2: depth 80
borrow2_induct: mode prove
borrow2_induct: depth 56
borrow2_cover: mode cover
borrow2_cover: depth 40

[engines]
sites2: smtbmc yices
sites2_alone: smtbmc yices
sites2_drops: smtbmc yices
sites2_weights: smtbmc yices
sites2_light: smtbmc yices
sites3_light: smtbmc yices
sites2_full_bmc: abc bmc3
steady2: smtbmc yices
steady3: smtbmc yices
steady4: smtbmc yices
borrow2: abc bmc3
borrow2_induct: smtbmc yices
borrow2_cover: smtbmc yices

[script]
sites2: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=4 -G WEIGHT_MAX=6 -G LONE_DROP=0 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
sites2_alone: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=4 -G WEIGHT_MAX=6 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
sites2_drops: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=4 -G WEIGHT_MAX=6 -G DROP_SLACK=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
sites2_weights: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=2 -G WEIGHT_MAX=3 -G EXH_ONLY=1 -G DROP_SLACK=1 -G LIGHT=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
sites2_light: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=4 -G WEIGHT_MAX=1 -G DROP_SLACK=1 -G LIGHT=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
sites2_full_bmc: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=4 -G WEIGHT_MAX=255 -G DROP_SLACK=1 -G LIGHT=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
sites3_light: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=3 -D SAW_NUM_CTX=6 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=2 -G WEIGHT_MAX=1 -G EXH_ONLY=1 -G DROP_SLACK=1 -G LIGHT=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
steady2: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=4 -G WEIGHT_MAX=6 -G STEADY=1 -G LONE_DROP=0 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
steady3: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=3 -D SAW_NUM_CTX=6 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=2 -G WEIGHT_MAX=3 -G STEADY=1 -G EXH_ONLY=1 -G LONE_DROP=0 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
steady4: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=4 -D SAW_NUM_CTX=4 -D SAW_WIN_LEN=16 -D SAW_NUM_PHASES=2 -G WEIGHT_MAX=2 -G STEADY=1 -G EXH_ONLY=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
borrow2: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=2 -D SAW_WIN_LEN=8 -D SAW_NUM_PHASES=2 -D SAW_QUANTUM=16 -G WEIGHT_MAX=2 -G EXH_ONLY=1 -G BORROW=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
borrow2_cover: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=2 -D SAW_WIN_LEN=8 -D SAW_NUM_PHASES=2 -D SAW_QUANTUM=16 -G WEIGHT_MAX=2 -G EXH_ONLY=1 -G BORROW=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
borrow2_induct: read_slang --no-implicit-memories -D SYNTHESIS -D SAW_NUM_PORTS=2 -D SAW_NUM_CTX=2 -D SAW_WIN_LEN=8 -D SAW_NUM_PHASES=2 -D SAW_QUANTUM=16 -G WEIGHT_MAX=2 -G EXH_ONLY=1 -G BORROW=1 -G INDUCT=1 saw_pkg.sv saw_sched.sv saw_fv_sched_wait.sv --top saw_fv_sched_wait
prep -flatten -top saw_fv_sched_wait
opt -full
opt_clean -purge

[files]
rtl/saw_pkg.sv
rtl/units/saw_sched.sv
formal/sched_wait/saw_fv_sched_wait.sv
