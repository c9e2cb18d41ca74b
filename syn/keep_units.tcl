# Run by the flow after reading the design (SYNTH_CANONICALIZE_TCL): every unit instance
# (module stf_<unit>$<instance path> after slang) stays a module in the netlist, and so do
# the two counter blocks of stf_adm: ABC maps one module at a time, and stf_adm flattened
# took over 10 GB in ABC. The layout sub-blocks (microarchitecture, Layout blocks) stay
# modules too.
foreach unit {stf_ing stf_fcm stf_buf stf_buf_xbar stf_buf_bank stf_lnk stf_lnk_mem stf_adm
              stf_adm_q stf_adm_pg stf_cng stf_qm stf_qm_cnt stf_qm_node
              stf_qm_qstate stf_sch stf_rd stf_mcr stf_csr stf_csr_cq stf_csr_pfc
              stf_csr_sweep} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
# Sub-blocks that are some instances of a module only: the counter RAMs of the stats
# lanes (not those inside stf_csr_cq, stf_csr_pfc and stf_csr_sweep), the write queue of
# stf_qm's INFO memory, stf_mcr_rc's release tables and stf_mcr's output FIFO
setattr -mod -set keep_hierarchy 1 "stf_csr_ctr\$stf_csr.u_stats.g_pipe_lane*"
setattr -mod -set keep_hierarchy 1 "stf_qm_wq\$stf_qm.u_info.u_wq"
setattr -mod -set keep_hierarchy 1 "stf_ram_tp\$stf_mcr.u_rc.g_tbl*"
setattr -mod -set keep_hierarchy 1 "stf_fifo\$stf_mcr.u_out"
