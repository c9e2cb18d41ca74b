# Run by the flow after reading the design (SYNTH_CANONICALIZE_TCL): every unit instance
# (module stf_<unit>$<instance path> after slang) stays a module in the netlist, and so do
# the two counter blocks of stf_adm: ABC maps one module at a time, and stf_adm flattened
# took over 10 GB in ABC.
foreach unit {stf_ing stf_fcm stf_buf stf_lnk stf_adm stf_adm_q stf_adm_pg stf_cng stf_qm
              stf_sch stf_rd stf_mcr stf_csr} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
