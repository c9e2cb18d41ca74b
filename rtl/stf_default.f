// Default build: 8 ports per pipe, 16,384 cells, 8 queues per port, 8 banks
+define+STF_PORTS_PER_PIPE=8
+define+STF_NUM_CELLS=16384
+define+STF_QUEUES_PER_PORT=8
+define+STF_NUM_BANKS=8
-f rtl/stf_files.f
