// Formal build of stf_sch: 2 ports per pipe, 2 unicast queues a port (4 queues a port
// with the multicast ones), 64 cells in 4 banks
+define+STF_PORTS_PER_PIPE=2
+define+STF_NUM_CELLS=64
+define+STF_QUEUES_PER_PORT=2
+define+STF_NUM_BANKS=4
rtl/common/stf_pkg.sv
rtl/common/stf_ram_tp.sv
rtl/common/stf_rr_arb.sv
rtl/units/stf_sch_shp.sv
rtl/units/stf_sch.sv
