+define+SAW_NUM_PORTS=2
+define+SAW_NUM_CTX=8
+define+SAW_WIN_LEN=96
+define+SAW_NUM_PHASES=8
-f rtl/saw_files.f
