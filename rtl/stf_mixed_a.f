// Mixed build: 8 ports per pipe, 4,096 cells, 4 queues per port, 8 banks
+define+STF_PORTS_PER_PIPE=8
+define+STF_NUM_CELLS=4096
+define+STF_QUEUES_PER_PORT=4
+define+STF_NUM_BANKS=8
-f rtl/stf_files.f
