# Routed layout figures per corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [get_clocks clk]

# Extract parasitics from the routed wires
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(OBJECTS_DIR)/pyr_layout.spef
read_spef $::env(OBJECTS_DIR)/pyr_layout.spef

set report [open $::env(REPORTS_DIR)/pyr_layout.txt w]
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
puts $report "units time [sta::unit_scale_abbrev_suffix time]"

# Count cells and their area
# Fill, tap and other physical-only cells are counted apart from logic.
set logic 0
set physical 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] ne "CORE"} {
    incr physical
    continue
  }
  incr logic
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $report "cells $logic physical $physical"
puts $report [format "area %.1f core %.1f" $area $core_area]

# Count signal nets without wires
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# Report slack per corner
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  set tns [sta::total_negative_slack -max -corner $corner]
  puts $report [format "corner %s setup %.1f hold %.1f tns %.1f" $corner $setup $hold $tns]
}
puts $report "end of report"
close $report
