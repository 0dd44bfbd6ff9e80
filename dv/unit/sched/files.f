+define+SAW_NUM_PORTS=4
+define+SAW_NUM_CTX=16
+define+SAW_WIN_LEN=64
+define+SAW_NUM_PHASES=16
rtl/saw_pkg.sv
rtl/units/saw_sched.sv
dv/unit/sched/saw_sched_wait_sva.sv
dv/unit/sched/tb_sched.sv
