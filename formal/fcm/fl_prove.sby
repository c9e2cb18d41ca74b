# Free list of stf_fcm on its proof build (8 cells, 2 banks of 4 rows): every property and
# the harness's invariants by k-induction; owned_free also lets the sources free the
# unit's own cells. cover reaches traffic (step 10) and a cell allocated, freed and
# allocated again (step 15).
[tasks]
prove
owned_free
cover

[options]
~cover: mode prove
~cover: depth 3
cover: mode cover
cover: depth 16
vcd_sim on
timeout 1800

[engines]
smtbmc bitwuzla

[script]
~owned_free: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm_proof.f stf_fcm_fv.sv --top stf_fcm_fv
owned_free: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm_proof.f stf_fcm_fv.sv -G FREE_UNIT_CELLS=1 --top stf_fcm_fv
prep -top stf_fcm_fv

[files]
rtl/stf_formal_fcm_proof.f ../../rtl/stf_formal_fcm_proof.f
rtl/common/stf_pkg.sv ../../rtl/common/stf_pkg.sv
rtl/common/stf_ram_sp.sv ../../rtl/common/stf_ram_sp.sv
rtl/common/stf_ram_tp.sv ../../rtl/common/stf_ram_tp.sv
rtl/common/stf_secded_enc.sv ../../rtl/common/stf_secded_enc.sv
rtl/common/stf_secded_dec.sv ../../rtl/common/stf_secded_dec.sv
rtl/units/stf_fcm_bank.sv ../../rtl/units/stf_fcm_bank.sv
rtl/units/stf_fcm_own.sv ../../rtl/units/stf_fcm_own.sv
rtl/units/stf_fcm.sv ../../rtl/units/stf_fcm.sv
stf_fcm_fv.sv
