# Free list of stf_fcm on its proof build (8 cells, 2 banks of 4 rows): every property and
# the harness's invariants by k-induction; owned_free also lets the sources free the
# unit's own cells; stack proves the same with the banks' SPILL_TH and FILL_TH at 1, so
# freed cells go through the RAM stacks. cover reaches traffic (step 10) and a cell
# allocated, freed and allocated again (step 15); stack_cover the same with the freed
# cell spilled to its stack and filled back out (step 21).
[tasks]
prove
owned_free
stack
cover
stack_cover

[options]
prove: mode prove
prove: depth 2
owned_free: mode prove
owned_free: depth 2
stack: mode prove
stack: depth 2
cover: mode cover
cover: depth 16
stack_cover: mode cover
stack_cover: depth 22
vcd_sim on
timeout 1800

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm_proof.f stf_fcm_fv.sv --top stf_fcm_fv
cover: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm_proof.f stf_fcm_fv.sv --top stf_fcm_fv
owned_free: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm_proof.f stf_fcm_fv.sv -G FREE_UNIT_CELLS=1 --top stf_fcm_fv
stack: read_slang -D SYNTHESIS -D FORMAL -D STF_FV_BANK_SPILL_TH=1 -D STF_FV_BANK_FILL_TH=1 -f rtl/stf_formal_fcm_proof.f stf_fcm_fv.sv --top stf_fcm_fv
stack_cover: read_slang -D SYNTHESIS -D FORMAL -D STF_FV_BANK_SPILL_TH=1 -D STF_FV_BANK_FILL_TH=1 -f rtl/stf_formal_fcm_proof.f stf_fcm_fv.sv --top stf_fcm_fv
prep -top stf_fcm_fv
memory_map
opt -fast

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
