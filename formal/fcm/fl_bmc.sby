# Free list of stf_fcm at 32 cells, 4 banks of 8 rows, bounded from reset: the properties
# proved on the proof build, here on a build whose bank lists also use the RAM stack
# (2 rows a bank built into it, then filled back). Init takes 9 cycles, so depth 15
# leaves 6 cycles of traffic. The invariants are left to the proof and the Verilator run.
[tasks]
bmc

[options]
mode bmc
depth 15
timeout 1800

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm.f stf_fcm_fv.sv --top stf_fcm_fv
prep -top stf_fcm_fv
delete t:$check n:p_fl_inv_* %i

[files]
rtl/stf_formal_fcm.f ../../rtl/stf_formal_fcm.f
rtl/common/stf_pkg.sv ../../rtl/common/stf_pkg.sv
rtl/common/stf_ram_sp.sv ../../rtl/common/stf_ram_sp.sv
rtl/common/stf_ram_tp.sv ../../rtl/common/stf_ram_tp.sv
rtl/common/stf_secded_enc.sv ../../rtl/common/stf_secded_enc.sv
rtl/common/stf_secded_dec.sv ../../rtl/common/stf_secded_dec.sv
rtl/units/stf_fcm_bank.sv ../../rtl/units/stf_fcm_bank.sv
rtl/units/stf_fcm_own.sv ../../rtl/units/stf_fcm_own.sv
rtl/units/stf_fcm.sv ../../rtl/units/stf_fcm.sv
stf_fcm_fv.sv
