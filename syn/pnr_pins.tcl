# Pin placement hook (PRE_IO_PLACEMENT_TCL): no pins on the stretch of a die edge that a
# macro's pin side faces within STF_PIN_KEEPOUT um, so that the channel in front of the
# macro's pins is not filled by block pins.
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
  # the macro side its signal pins sit on, from the centre of their shapes
  set xs 0
  set ys 0
  set count 0
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin [$iterm getBBox]
    set xs [expr {$xs + ([$pin xMin] + [$pin xMax]) / 2.0}]
    set ys [expr {$ys + ([$pin yMin] + [$pin yMax]) / 2.0}]
    incr count
  }
  if {$count == 0} {
    continue
  }
  set cx [expr {$xs / $count}]
  set cy [expr {$ys / $count}]
  set sides [dict create \
    left [expr {$cx - [$box xMin]}] right [expr {[$box xMax] - $cx}] \
    bottom [expr {$cy - [$box yMin]}] top [expr {[$box yMax] - $cy}]]
  set side [lindex [lsort -real -stride 2 -index 1 $sides] 0]
  set xspan "[expr {max([$box xMin] - $keepout, [$die xMin]) / double($dbu)}]-[expr {min([$box xMax] + $keepout, [$die xMax]) / double($dbu)}]"
  set yspan "[expr {max([$box yMin] - $keepout, [$die yMin]) / double($dbu)}]-[expr {min([$box yMax] + $keepout, [$die yMax]) / double($dbu)}]"
  switch $side {
    left {
      set gap [expr {[$box xMin] - [$die xMin]}]
      set region left:$yspan
    }
    right {
      set gap [expr {[$die xMax] - [$box xMax]}]
      set region right:$yspan
    }
    bottom {
      set gap [expr {[$box yMin] - [$die yMin]}]
      set region bottom:$xspan
    }
    top {
      set gap [expr {[$die yMax] - [$box yMax]}]
      set region top:$xspan
    }
  }
  if {$gap < $keepout} {
    lappend excludes -exclude $region
  }
}
puts "pnr_pins: [expr {[llength $excludes] / 2}] edge stretches facing macro pins excluded"
set ::env(PLACE_PINS_ARGS) [concat [env_var_or_empty PLACE_PINS_ARGS] $excludes]
