# Worst slack per corner, logic cells and unrouted nets of the final layout, run after
# the final report

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Worst setup and hold slack at each corner, with the path end
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack] 0]
    if {$path eq ""} {
      error "no constrained $check path at corner $corner"
    }
    set slack [get_property $path slack]
    set endpoint [get_full_name [get_property $path endpoint]]
    puts $report [format "%s_%s %.1f %s" $check $corner $slack $endpoint]
  }
}

# Logic cells and their area, without tap and filler cells. Hold repair names its
# buffers hold<N>, so they are counted by name.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set hold_buffers 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  incr cells
  if {[regexp {(^|/)hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy]}]
puts $report "cells $cells"
puts $report "hold_buffers $hold_buffers"
puts $report [format "area %.1f" [expr {$area / $dbu / $dbu}]]
puts $report [format "core_area %.1f" [expr {$core_area / $dbu / $dbu}]]

# Signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"
close $report
