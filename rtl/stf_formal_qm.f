// Formal build of stf_qm: 2 ports per pipe, 2 unicast queues a port (16 queues with the
// multicast ones), 256 cells (the fewest stf_qm_cnt's count widths allow)
+define+STF_PORTS_PER_PIPE=2
+define+STF_NUM_CELLS=256
+define+STF_QUEUES_PER_PORT=2
+define+STF_NUM_BANKS=4
rtl/common/stf_pkg.sv
rtl/common/stf_rr_arb.sv
rtl/units/stf_qm_wq.sv
rtl/units/stf_qm_qstate.sv
rtl/units/stf_qm_node.sv
rtl/units/stf_qm_cnt.sv
rtl/units/stf_qm_cut.sv
rtl/units/stf_qm.sv
