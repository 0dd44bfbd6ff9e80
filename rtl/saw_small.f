+define+SAW_NUM_PORTS=1
+define+SAW_NUM_CTX=4
+define+SAW_WIN_LEN=32
+define+SAW_NUM_PHASES=4
-f rtl/saw_files.f
