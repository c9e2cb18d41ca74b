// Bounded formal build of stf_fcm and its Verilator run: 32 cells in 4 banks of 8 rows,
// 2 rows a bank built into the RAM stack
+define+STF_PORTS_PER_PIPE=4
+define+STF_NUM_CELLS=32
+define+STF_QUEUES_PER_PORT=4
+define+STF_NUM_BANKS=4
rtl/common/stf_pkg.sv
rtl/common/stf_ram_sp.sv
rtl/common/stf_ram_tp.sv
rtl/common/stf_secded_enc.sv
rtl/common/stf_secded_dec.sv
rtl/units/stf_fcm_bank.sv
rtl/units/stf_fcm_own.sv
rtl/units/stf_fcm.sv
