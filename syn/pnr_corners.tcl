# Stage hook (POST_<step>_TCL): setup and hold slack at each corner, and after detailed
# routing the nets left without wires, into <reports>/stf_<step>.rpt for syn/pnr_report.py.
set hook [lindex [info level 0] 1]
set step [string tolower [regsub {^POST_(.*)_TCL$} $hook {\1}]]
set rpt [open $::env(REPORTS_DIR)/stf_$step.rpt w]
if {$step eq "detail_route"} {
  # detail_route.tcl estimates no parasitics: connectivity only
  set unrouted 0
  set nets 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
      incr unrouted
    }
  }
  puts $rpt "nets $nets"
  puts $rpt "unrouted $unrouted"
} else {
  if {$step in {floorplan detail_place cts}} {
    estimate_parasitics -placement
  }
  foreach corner {WC BC} {
    puts $rpt [format "%s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" $corner \
      [sta::worst_slack -corner $corner -max] \
      [sta::total_negative_slack -corner $corner -max] \
      [sta::worst_slack -corner $corner -min] \
      [sta::total_negative_slack -corner $corner -min]]
  }
}
close $rpt
