// Design sources in compile order (paths from the repository root)
rtl/common/stf_pkg.sv
rtl/common/stf_ram_sp.sv
rtl/common/stf_ram_tp.sv
rtl/common/stf_secded_enc.sv
rtl/common/stf_secded_dec.sv
rtl/common/stf_fifo.sv
rtl/common/stf_rr_arb.sv
rtl/units/stf_ing.sv
rtl/units/stf_fcm_bank.sv
rtl/units/stf_fcm_own.sv
rtl/units/stf_fcm.sv
rtl/units/stf_buf_xbar.sv
rtl/units/stf_buf_bank.sv
rtl/units/stf_buf.sv
rtl/units/stf_lnk_mem.sv
rtl/units/stf_lnk.sv
rtl/units/stf_adm_grp.sv
rtl/units/stf_adm_tab.sv
rtl/units/stf_adm_hr.sv
rtl/units/stf_adm_pg.sv
rtl/units/stf_adm_q.sv
rtl/units/stf_adm.sv
rtl/units/stf_cng_wred.sv
rtl/units/stf_cng_wd.sv
rtl/units/stf_cng.sv
rtl/units/stf_qm_cnt.sv
rtl/units/stf_qm_cut.sv
rtl/units/stf_qm_node.sv
rtl/units/stf_qm_wq.sv
rtl/units/stf_qm_qstate.sv
rtl/units/stf_qm.sv
rtl/units/stf_sch_shp.sv
rtl/units/stf_sch.sv
rtl/units/stf_rd_wd.sv
rtl/units/stf_rd.sv
rtl/units/stf_mcr_pool.sv
rtl/units/stf_mcr_rc.sv
rtl/units/stf_mcr_walk.sv
rtl/units/stf_mcr.sv
rtl/units/stf_csr_ctr.sv
rtl/units/stf_csr_pfc.sv
rtl/units/stf_csr_errs.sv
rtl/units/stf_csr_sweep.sv
rtl/units/stf_csr_cq.sv
rtl/units/stf_csr_stats.sv
rtl/units/stf_csr.sv
rtl/stf_top.sv
