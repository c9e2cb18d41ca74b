// Proof build of stf_fcm: 8 cells in 2 banks of 4 rows, small enough for the k-induction
// of the free-list properties to close
+define+STF_PORTS_PER_PIPE=4
+define+STF_NUM_CELLS=8
+define+STF_QUEUES_PER_PORT=4
+define+STF_NUM_BANKS=2
rtl/common/stf_pkg.sv
rtl/common/stf_ram_sp.sv
rtl/common/stf_ram_tp.sv
rtl/common/stf_secded_enc.sv
rtl/common/stf_secded_dec.sv
rtl/units/stf_fcm_bank.sv
rtl/units/stf_fcm_own.sv
rtl/units/stf_fcm.sv
