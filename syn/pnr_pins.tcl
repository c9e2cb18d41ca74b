# Pin placement hook (PRE_IO_PLACEMENT_TCL): no pins on the stretch of a die edge that a
# macro faces within STF_PIN_KEEPOUT um, so that the macro's channel is not filled by pins.
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set die [$block getDieArea]
set keepout [expr {$::env(STF_PIN_KEEPOUT) * $dbu}]
set excludes {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set x0 [expr {[$box xMin] - $keepout}]
  set x1 [expr {[$box xMax] + $keepout}]
  set y0 [expr {[$box yMin] - $keepout}]
  set y1 [expr {[$box yMax] + $keepout}]
  set xspan "[expr {max($x0, [$die xMin]) / double($dbu)}]-[expr {min($x1, [$die xMax]) / double($dbu)}]"
  set yspan "[expr {max($y0, [$die yMin]) / double($dbu)}]-[expr {min($y1, [$die yMax]) / double($dbu)}]"
  if {[$box xMin] - [$die xMin] < $keepout} {
    lappend excludes -exclude left:$yspan
  }
  if {[$die xMax] - [$box xMax] < $keepout} {
    lappend excludes -exclude right:$yspan
  }
  if {[$box yMin] - [$die yMin] < $keepout} {
    lappend excludes -exclude bottom:$xspan
  }
  if {[$die yMax] - [$box yMax] < $keepout} {
    lappend excludes -exclude top:$xspan
  }
}
puts "pnr_pins: [expr {[llength $excludes] / 2}] edge stretches in front of macros excluded"
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]
