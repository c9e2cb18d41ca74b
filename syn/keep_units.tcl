# Run by the flow after reading the design (SYNTH_CANONICALIZE_TCL): every unit instance
# (module stf_<unit>$<instance path> after slang) stays a module in the netlist.
foreach unit {stf_ing stf_fcm stf_buf stf_lnk stf_adm stf_cng stf_qm stf_sch stf_rd
              stf_mcr stf_csr} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
