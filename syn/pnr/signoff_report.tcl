set report_file [open $::env(REPORTS_DIR)/signoff.rpt w]

# timing per corner
foreach corner $::env(CORNERS) {
  puts $report_file "setup_worst_slack $corner [worst_slack -max -corner $corner]"
  puts $report_file "setup_total_negative_slack $corner [total_negative_slack -max -corner $corner]"
  puts $report_file "hold_worst_slack $corner [worst_slack -min -corner $corner]"
  puts $report_file "hold_total_negative_slack $corner [total_negative_slack -min -corner $corner]"
}

# cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] in $physical_only } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set cell_area [expr { $cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
puts $report_file "cells $cells"
puts $report_file "macros $macros"
puts $report_file "cell_area [format %.1f $cell_area]"
puts $report_file "core_area [format %.1f $core_area]"
puts $report_file "utilization [format %.1f [expr { 100.0 * $cell_area / $core_area }]]"

# nets without wires
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report_file "signal_nets $signal_nets"
puts $report_file "unrouted_nets $unrouted"

close $report_file
