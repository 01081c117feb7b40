# sign-off figures after the final extraction, each in a file of its own
set reports $::env(REPORTS_DIR)

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 3 -format json > $reports/6_signoff_setup_$corner.json
  report_checks -path_delay min -corner $corner -group_path_count 3 -format json > $reports/6_signoff_hold_$corner.json
}

# gaps in the constraints, such as a port without a minimum or maximum delay; a clean design leaves it empty
check_setup -verbose > $reports/6_signoff_constraints.rpt

set figures [open $reports/6_signoff.rpt w]

# nets with two or more pins and no wire
set routed 0
set open 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr open
  } else {
    incr routed
  }
}
puts $figures "nets_routed $routed"
puts $figures "nets_open $open"

# cells without fillers, taps and decaps; hold repair names its buffers holdN
set cells 0
set hold_buffers 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set physical [find_physical_only_masters]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [lsearch -exact $physical $master] < 0 && ![string match DECAP* [$master getName]] } {
    incr cells
    if { [regexp {^hold[0-9]+$} [$inst getName]] } {
      incr hold_buffers
    }
    set cell_area [expr { $cell_area + $area }]
  }
}
set units [[ord::get_db_tech] getDbUnitsPerMicron]
set die [[ord::get_db_block] getDieArea]
puts $figures "cells $cells"
puts $figures "hold_buffers $hold_buffers"
puts $figures "macros $macros"
puts $figures "cell_area [format %.1f [expr { $cell_area / $units / $units }]]"
puts $figures "macro_area [format %.1f [expr { $macro_area / $units / $units }]]"
puts $figures "die_area [format %.1f [expr { double([$die dx]) * [$die dy] / $units / $units }]]"
close $figures
