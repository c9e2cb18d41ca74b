// Mixed build: 4 ports per pipe, 8,192 cells, 8 queues per port, 4 banks
+define+STF_PORTS_PER_PIPE=4
+define+STF_NUM_CELLS=8192
+define+STF_QUEUES_PER_PORT=8
+define+STF_NUM_BANKS=4
-f rtl/stf_files.f
