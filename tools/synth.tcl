# ARGUMENTS
set top ""
set file_list ""
set sdc_file ""
set reset_port ""
set out_dir ""
set stages_dir ""
set params {}
foreach {flag value} $argv {
  switch -- $flag {
    -top { set top $value }
    -f { set file_list $value }
    -sdc { set sdc_file $value }
    -reset { set reset_port $value }
    -out { set out_dir $value }
    -stages { set stages_dir $value }
    -param { lappend params $value }
    default { error "synth.tcl: unknown argument $flag" }
  }
}
foreach {name value} [list -top $top -f $file_list -sdc $sdc_file -out $out_dir] {
  if {$value eq ""} { error "synth.tcl: $name is missing" }
}

proc require_env {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return [string trim $::env($name)]
}

proc require_file {path} {
  if {![file isfile $path]} { error "synth.tcl: missing file $path" }
  return $path
}

# FILE LIST
# Only what the project's lists use is accepted, so a new kind of entry stops the run.
proc read_file_list {path} {
  set sources {}
  set includes {}
  set defines {}
  set handle [open [require_file $path] r]
  set text [read $handle]
  close $handle
  foreach line [split $text "\n"] {
    regsub {(//|#).*$} $line {} line
    foreach word $line {
      if {[string match +incdir+* $word]} {
        foreach dir [lrange [split $word +] 2 end] {
          if {$dir ne ""} { lappend includes $dir }
        }
      } elseif {[string match +define+* $word]} {
        foreach define [lrange [split $word +] 2 end] {
          if {$define ne ""} { lappend defines $define }
        }
      } elseif {[string match {[-+]*} $word]} {
        error "synth.tcl: $path: entry $word is not understood"
      } else {
        lappend sources [require_file $word]
      }
    }
  }
  if {[llength $sources] == 0} { error "synth.tcl: $path lists no sources" }
  return [list $sources $includes $defines]
}

# LIBRARIES
set libraries [require_env SYNTH_LIBS]
foreach library $libraries { require_file $library }
read_liberty $libraries
set_dont_use [require_env SYNTH_DONT_USE]

set lefs [require_env SYNTH_LEFS]
foreach lef $lefs { require_file $lef }
read_lef $lefs
flow_source [require_file [require_env SYNTH_RC]]

set_tie_cells -high [require_env SYNTH_TIE_HIGH] -low [require_env SYNTH_TIE_LOW]
set_port_buffer [require_env SYNTH_PORT_BUFFER]
set_thread_count [require_env SYNTH_THREADS]

# DESIGN
lassign [read_file_list $file_list] sources includes defines
set read_options [list -top $top]
foreach dir $includes { lappend read_options -include $dir }
foreach define $defines { lappend read_options -define $define }
foreach param $params { lappend read_options -parameter $param }
read_rtl {*}$read_options $sources

# Every module keeps its border in the netlist so that cells and paths can be
# counted per unit. Logic is still optimised across the borders, which gives
# the same netlist as a flat build.
set_keep_hierarchy -all -across
set_design_rules -same_polarity
if {$reset_port ne ""} { set_reset_inputs $reset_port }

# CONSTRAINTS
read_sdc [require_file $sdc_file]

# SYNTHESIS
# Aim 5% inside the clock. The netlist is timed before layout buffers its wide
# nets, and the check holds both that timing and the estimate to the full period.
set_layout_estimate -figures {aim 0.95}
if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

# NETLIST AND REPORTS
file mkdir $out_dir
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_checks -path_count 10 > $out_dir/paths.rpt
report_checks -path_count 2000 -format end > $out_dir/endpoints.rpt
report_check_types > $out_dir/design_rules.rpt
report_cell_usage > $out_dir/cells.rpt

# UNITS
# A unit is an instance in the top module. Cells of the top itself count
# under the top's name.
proc unit_of {name top} {
  if {[regexp {^([^/]+)/} $name -> unit]} { return $unit }
  return $top
}

proc unit_of_pin {name top} {
  if {[string first / $name] < 0} { return $top }
  return [unit_of [string range $name 0 [expr {[string last / $name] - 1}]] $top]
}

set unit_cells [dict create]
set unit_area [dict create]
set unit_registers [dict create]
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell] $top]
  dict incr unit_cells $unit
  if {![dict exists $unit_area $unit]} { dict set unit_area $unit 0.0 }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + [get_property $cell area]}]
}
foreach cell [all_registers -cells] {
  dict incr unit_registers [unit_of [get_full_name $cell] $top]
}

# Untimed endpoints are listed. Set or clear pins that are tied off and data
# pins with a constant have no path, and a register without a clock is
# reported by the constraints reader instead.
set async_pins [dict create]
foreach pin [all_registers -async_pins] { dict set async_pins [get_full_name $pin] 1 }

set unit_slack [dict create]
set unit_end [dict create]
set untimed_data 0
set untimed_async 0
set untimed_file [open $out_dir/untimed.txt w]
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set name [get_full_name $pin]
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    if {[dict exists $async_pins $name]} { incr untimed_async } else { incr untimed_data }
    puts $untimed_file $name
    continue
  }
  set unit [unit_of_pin $name $top]
  if {![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit]} {
    dict set unit_slack $unit $slack
    dict set unit_end $unit $pin
  }
}
close $untimed_file

set units_file [open $out_dir/units.tsv w]
puts $units_file "unit\tcells\tregisters\tarea\tworst_slack\tendpoint"
foreach unit [lsort [dict keys $unit_cells]] {
  if {[dict exists $unit_slack $unit]} {
    set slack [format %.1f [dict get $unit_slack $unit]]
    set end [get_full_name [dict get $unit_end $unit]]
  } else {
    set slack -
    set end -
  }
  set registers 0
  if {[dict exists $unit_registers $unit]} { set registers [dict get $unit_registers $unit] }
  puts $units_file [join [list $unit [dict get $unit_cells $unit] $registers \
      [format %.3f [dict get $unit_area $unit]] $slack $end] "\t"]
}
close $units_file

foreach unit [lsort [dict keys $unit_end]] {
  report_checks -to [dict get $unit_end $unit] >> $out_dir/unit_paths.rpt
}

# PORTS WITHOUT LOGIC
set unread_inputs {}
foreach port [all_inputs] {
  if {[llength [get_fanout -from $port -endpoints_only]] == 0} { lappend unread_inputs [get_full_name $port] }
}
set constant_outputs {}
foreach port [all_outputs] {
  if {[llength [get_fanin -to $port -startpoints_only]] == 0} { lappend constant_outputs [get_full_name $port] }
}

# SUMMARY
set clocks [all_clocks]
if {[llength $clocks] != 1} { error "synth.tcl: expected one clock, found [llength $clocks]" }
set clock_period [get_property [lindex $clocks 0] period]
set summary_file [open $out_dir/summary.tsv w]
puts $summary_file "top\t$top"
puts $summary_file "period\t$clock_period"
puts $summary_file "worst_slack\t[format %.1f [worst_slack]]"
puts $summary_file "total_negative_slack\t[format %.1f [total_negative_slack]]"
puts $summary_file "cells\t[llength [get_cells *]]"
puts $summary_file "registers\t[llength [all_registers -cells]]"
puts $summary_file "untimed_data_endpoints\t$untimed_data"
puts $summary_file "untimed_async_endpoints\t$untimed_async"
puts $summary_file "unread_inputs\t[join $unread_inputs " "]"
puts $summary_file "constant_outputs\t[join $constant_outputs " "]"
close $summary_file
