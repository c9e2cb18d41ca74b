# Run by the flow after reading the design (SYNTH_CANONICALIZE_TCL): every unit instance
# (module stf_<unit>$<instance path> after slang) stays a module in the netlist, and so do
# the two counter blocks of stf_adm: ABC maps one module at a time, and stf_adm flattened
# took over 10 GB in ABC. The layout sub-blocks of stf_buf and stf_lnk stay modules too.
foreach unit {stf_ing stf_fcm stf_buf stf_buf_xbar stf_buf_bank stf_lnk stf_lnk_mem stf_adm
              stf_adm_q stf_adm_pg stf_cng stf_qm stf_sch stf_rd stf_mcr stf_csr} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
