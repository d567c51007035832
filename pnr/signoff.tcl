source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(SIGNOFF_REPORT) w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set path [lindex $paths 0]
    set endpoint [get_full_name [$path pin]]
    puts $report [format "slack %s %s %.2f %s" $corner $check [sta::time_sta_ui [$path slack]] $endpoint]
  }
}

# ROUTING
# A signal net with two or more pins and no wire is counted as unrouted.
set signal_nets 0
set routed_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} { continue }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  } else {
    incr routed_nets
  }
}
puts $report "nets signal $signal_nets routed $routed_nets unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] { puts $report "unrouted $name" }

# CELLS
set block [ord::get_db_block]
set cells 0
set area 0.0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_SPACER"} { continue }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report [format "cells %d area %.1f" $cells $area]
close $report
