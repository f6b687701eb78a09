# figures of the finished layout, one "name value" line each
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[string match CORE* [$master getType]] && [$master getType] ne "CORE_SPACER"} {
    incr cells
  }
}
puts $signoff_file "cells $cells"
puts $signoff_file "macros $macros"

# area of every instance but fill, against the core
set dbu [$block getDefUnits]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] eq "CORE_SPACER"} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]
puts $signoff_file "area_um2 $area"
puts $signoff_file "core_um2 $core_area"

# nets with pins on two or more instances and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff_file "unrouted_nets $unrouted"

foreach corner [sta::corners] {
  set name [$corner name]
  foreach {side min_max} {setup max hold min} {
    puts $signoff_file "${side}_wns_$name [sta::worst_slack_scene $corner $min_max]"
    puts $signoff_file "${side}_tns_$name [sta::total_negative_slack_scene_cmd $corner $min_max]"
  }
}
close $signoff_file
