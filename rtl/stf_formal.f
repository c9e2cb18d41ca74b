// Formal build: 4 ports per pipe, 64 cells, 4 queues per port, 4 banks; free list and
// refcount units only
+define+STF_PORTS_PER_PIPE=4
+define+STF_NUM_CELLS=64
+define+STF_QUEUES_PER_PORT=4
+define+STF_NUM_BANKS=4
rtl/common/stf_pkg.sv
rtl/common/stf_ram_sp.sv
rtl/common/stf_secded_enc.sv
rtl/common/stf_secded_dec.sv
rtl/units/stf_fcm_bank.sv
rtl/units/stf_fcm_own.sv
rtl/units/stf_fcm.sv
rtl/units/stf_mcr_rc.sv
