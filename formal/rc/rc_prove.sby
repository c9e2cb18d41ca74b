# Refcounts and releases of stf_mcr_rc built with 16 packet entries:
# k-induction for the properties, and a cover run that reaches each case
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
vcd_sim on
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal.f rtl/common/stf_ram_tp.sv stf_mcr_rc_fv.sv -G SPAN_W=4 --top stf_mcr_rc_fv
prep -top stf_mcr_rc_fv

[files]
rtl/stf_formal.f ../../rtl/stf_formal.f
rtl/common/stf_pkg.sv ../../rtl/common/stf_pkg.sv
rtl/common/stf_ram_sp.sv ../../rtl/common/stf_ram_sp.sv
rtl/common/stf_secded_enc.sv ../../rtl/common/stf_secded_enc.sv
rtl/common/stf_secded_dec.sv ../../rtl/common/stf_secded_dec.sv
rtl/units/stf_fcm_bank.sv ../../rtl/units/stf_fcm_bank.sv
rtl/units/stf_fcm_own.sv ../../rtl/units/stf_fcm_own.sv
rtl/units/stf_fcm.sv ../../rtl/units/stf_fcm.sv
rtl/units/stf_mcr_rc.sv ../../rtl/units/stf_mcr_rc.sv
rtl/common/stf_ram_tp.sv ../../rtl/common/stf_ram_tp.sv
stf_mcr_rc_fv.sv
