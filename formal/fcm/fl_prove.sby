# Free list of stf_fcm at 32 cells, 4 banks of 8 rows: every property with the harness's
# invariants by k-induction. Not run by make formal: the induction has not been closed.
[tasks]
prove
owned_free

[options]
mode prove
depth 4
timeout 1200

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm.f stf_fcm_fv.sv --top stf_fcm_fv
owned_free: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm.f stf_fcm_fv.sv -G FREE_UNIT_CELLS=1 --top stf_fcm_fv
prep -top stf_fcm_fv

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
