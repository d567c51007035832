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

# PORTS
# The smallest output load and input transition show that the constraints'
# loads and drivers were in force. Clock sources are left out, as they have
# no driving cell.
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] { lappend clock_ports [get_full_name $source] }
}
set outputs 0
set load_min {}
foreach port [all_outputs] {
  incr outputs
  set load [sta::capacitance_sta_ui [sta::port_ext_pin_cap $port max]]
  if {$load_min eq {} || $load < $load_min} { set load_min $load }
}
set inputs 0
set slew_min {}
foreach port [all_inputs] {
  if {[get_full_name $port] in $clock_ports} { continue }
  incr inputs
  foreach property {slew_min_rise slew_min_fall} {
    set slew [get_property $port $property]
    if {$slew_min eq {} || $slew < $slew_min} { set slew_min $slew }
  }
}
if {$outputs == 0 || $inputs == 0} {
  puts $report "ports none"
} else {
  puts $report [format "ports outputs %d load_min %.2f inputs %d slew_min %.2f" $outputs $load_min $inputs $slew_min]
}

# DESIGN RULES
# Counts from the timer after extraction
puts $report [format "rules slew %d capacitance %d fanout %d" [sta::max_slew_violation_count] \
  [sta::max_capacitance_violation_count] [sta::max_fanout_violation_count]]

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
