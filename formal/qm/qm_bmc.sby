# stf_qm at 16 queues and 40 nodes: the scoreboard properties bounded from reset, and a
# cover run that reaches a tracked entry leaving behind two others
[tasks]
order
cover

[options]
order: mode bmc
order: depth 6
cover: mode cover
cover: depth 10
vcd_sim on
timeout 1800

[engines]
# the cover run with yices: 42 s of solver time against 144 s with bitwuzla
order: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_qm.f stf_qm_fv.sv --top stf_qm_fv
prep -top stf_qm_fv

[files]
rtl/stf_formal_qm.f ../../rtl/stf_formal_qm.f
rtl/common/stf_pkg.sv ../../rtl/common/stf_pkg.sv
rtl/common/stf_rr_arb.sv ../../rtl/common/stf_rr_arb.sv
rtl/units/stf_qm_wq.sv ../../rtl/units/stf_qm_wq.sv
rtl/units/stf_qm_qstate.sv ../../rtl/units/stf_qm_qstate.sv
rtl/units/stf_qm_node.sv ../../rtl/units/stf_qm_node.sv
rtl/units/stf_qm_cnt.sv ../../rtl/units/stf_qm_cnt.sv
rtl/units/stf_qm_cut.sv ../../rtl/units/stf_qm_cut.sv
rtl/units/stf_qm.sv ../../rtl/units/stf_qm.sv
stf_qm_fv.sv
