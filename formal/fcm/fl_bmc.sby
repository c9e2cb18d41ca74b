# Free list of stf_fcm at 32 cells, 4 banks of 8 rows: bounded from reset, one task a
# property. Init takes 9 cycles, so depth 18 (16) leaves 9 (7) cycles of traffic (a
# freed cell is not yet allocated again). owned_free lets the sources free the unit's own cells,
# which the unit refuses; cover reaches the cases.
[tasks]
no_handout_held
handout_single
refusal_exact
cells_conserved
no_dbl_alloc
audit_quiet
owned_free
cover

[options]
~cover: mode bmc
cover: mode cover
cover: depth 18
vcd_sim on
no_handout_held: depth 18
handout_single: depth 18
audit_quiet: depth 18
refusal_exact: depth 16
cells_conserved: depth 16
no_dbl_alloc: depth 18
owned_free: depth 16
timeout 1800

[engines]
~cover: abc bmc3
cover: smtbmc bitwuzla

[script]
~owned_free: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm.f stf_fcm_fv.sv --top stf_fcm_fv
owned_free: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_fcm.f stf_fcm_fv.sv -G FREE_UNIT_CELLS=1 --top stf_fcm_fv
prep -top stf_fcm_fv
no_handout_held: delete t:$check n:p_* %i n:p_fl_no_handout_held %d
handout_single: delete t:$check n:p_* %i n:p_fl_handout_single %d
refusal_exact: delete t:$check n:p_* %i n:p_fl_refusal_exact %d
cells_conserved: delete t:$check n:p_* %i n:p_fl_cells_conserved %d
no_dbl_alloc: delete t:$check n:p_* %i n:p_fl_no_dbl_alloc %d
audit_quiet: delete t:$check n:p_* %i n:p_fl_audit_quiet %d
owned_free: delete t:$check n:p_* %i n:p_fl_refusal_exact %d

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
