# Power grid of a glue block (PDN_TCL): the platform's grid, and M7 straps across the die
# that the sub-blocks' abstracts connect to (their own grids bring the power pins up on M6).
source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {2.0}
add_pdn_connect -grid {top} -layers {M6 M7}
# the sub-blocks: every macro that is not a platform RAM
set sub_blocks {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] && ![string match fake* [$master getName]]} {
    dict set sub_blocks [$master getName] 1
  }
}
if {[dict size $sub_blocks] > 0} {
  define_pdn_grid -name {sub_blocks} -voltage_domains {CORE} -macro \
    -cells [dict keys $sub_blocks] -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {sub_blocks} -layers {M6 M7}
}
