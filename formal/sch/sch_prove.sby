# stf_sch of pipe 0 at 2 ports, 4 queues a port: the pause bound by k-induction, the
# progress bound from reset to a depth past it, and a cover run
[tasks]
pause
progress
cover

[options]
pause: mode prove
pause: depth 6
progress: mode bmc
progress: depth 50
cover: mode cover
cover: depth 30
vcd_sim on
timeout 1800

[engines]
pause: smtbmc bitwuzla
progress: abc bmc3
cover: smtbmc bitwuzla

[script]
pause: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_sch.f rtl/common/stf_ram_rf.sv fakeregfile_32x46.sv stf_sch_fv.sv --top stf_sch_fv
~pause: read_slang -D SYNTHESIS -D FORMAL -f rtl/stf_formal_sch.f rtl/common/stf_ram_rf.sv fakeregfile_32x46.sv stf_sch_fv.sv -G ACTIVE_Q=2 --top stf_sch_fv
prep -top stf_sch_fv
pause: delete t:$check n:p_sch_pause_bound n:p_sch_deq_ready n:m_* %u %u %d
progress: delete t:$check n:p_sch_progress n:m_* %u %d

[files]
rtl/stf_formal_sch.f ../../rtl/stf_formal_sch.f
rtl/common/stf_pkg.sv ../../rtl/common/stf_pkg.sv
rtl/common/stf_ram_tp.sv ../../rtl/common/stf_ram_tp.sv
rtl/common/stf_rr_arb.sv ../../rtl/common/stf_rr_arb.sv
rtl/units/stf_sch_shp.sv ../../rtl/units/stf_sch_shp.sv
rtl/units/stf_sch.sv ../../rtl/units/stf_sch.sv
rtl/common/stf_ram_rf.sv ../../rtl/common/stf_ram_rf.sv
fakeregfile_32x46.sv ../common/fakeregfile_32x46.sv
stf_sch_fv.sv
