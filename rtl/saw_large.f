+define+SAW_NUM_PORTS=8
+define+SAW_NUM_CTX=32
+define+SAW_WIN_LEN=128
+define+SAW_NUM_PHASES=16
-f rtl/saw_files.f
