# Slow-corner timing of the synthesized netlist (OpenSTA in OpenROAD), before placement.
# The raw netlist has unbuffered high-fanout nets (a RAM address to 32 macro pins, enables
# to hundreds of flops, the reset to every flop) that the flow buffers at placement; so the
# netlist is timed twice: as synthesized, and after repair_design (buffering and sizing for
# slew, capacitance and fanout, no placement, no wire load). Environment: STF_NETLIST, STF_RPT, STF_LIBS,
# STF_LEFS, STF_DONT_USE, STF_SDC, and STF_TOP (stf_top unless set: one unit alone).
set rpt $::env(STF_RPT)
foreach lef $::env(STF_LEFS) {
  read_lef $lef
}
# Two corners: WC (slow) for setup, BC (fast) reported beside it; hold with an ideal clock
define_corners WC BC
foreach lib $::env(STF_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(STF_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(STF_NETLIST)
set top stf_top
if {[info exists ::env(STF_TOP)] && $::env(STF_TOP) ne ""} {
  set top $::env(STF_TOP)
}
link_design $top
read_sdc $::env(STF_SDC)
report_worst_slack -max -digits 1 > $rpt/raw_wns.rpt
report_tns -digits 1 > $rpt/raw_tns.rpt

set_dont_use $::env(STF_DONT_USE)
repair_design

set wns_file [open $rpt/wns.rpt w]
puts $wns_file [format "worst slack %.1f" [sta::worst_slack -corner WC -max]]
close $wns_file
report_tns -digits 1 > $rpt/tns.rpt
set corners [open $rpt/corners.rpt w]
foreach corner {WC BC} {
  puts $corners [format "%s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" $corner \
    [sta::worst_slack -corner $corner -max] \
    [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] \
    [sta::total_negative_slack -corner $corner -min]]
}
close $corners
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format summary > $rpt/worst20.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $rpt/worst20_full.rpt
report_checks -path_delay max -group_path_count 20000 -endpoint_path_count 1 \
  -slack_max 0 -format end > $rpt/failing_endpoints.rpt
# Hold at the fast corner, ideal clock: the 20 worst paths and every failing endpoint
report_checks -path_delay min -corner BC -group_path_count 20 -endpoint_path_count 1 \
  -format summary > $rpt/hold20_bc.rpt
report_checks -path_delay min -corner BC -group_path_count 20000 -endpoint_path_count 1 \
  -slack_max 0 -format end > $rpt/hold_failing_bc.rpt
