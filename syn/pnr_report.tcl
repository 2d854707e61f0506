# Gakyid-TM layout figures per corner

set report_file $::env(REPORTS_DIR)/6_gk_layout.rpt
set out [open $report_file w]

# Count logic cells and macros, leaving out fill, decap and tap cells
set block [ord::get_db_block]
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact $physical [$master getName]] >= 0 } {
    continue
  }
  if { [$master getType] == "BLOCK" } {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
    * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $out "cells $cells"
puts $out "macros $macros"

puts $out [format "area_um2 %.1f" $area]
set die [$block getDieArea]
puts $out [format "die_um2 %.1f" [expr {[ord::dbu_to_microns [$die dx]] \
  * [ord::dbu_to_microns [$die dy]]}]]

# Count signal nets with two or more pins and no routed wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "signal_nets $nets"
puts $out "unrouted_nets $unrouted"

# Take the worst setup and hold path of each corner
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
      -group_path_count 1]
    if { [llength $ends] == 0 } {
      puts $out "${kind}_slack_$corner none"
    } else {
      set slack [sta::format_time [[lindex $ends 0] slack] 3]
      puts $out "${kind}_slack_$corner $slack"
    }
  }
}

# Take the insertion delay of rising clock edges over every sink and both corners
sta::redirect_string_begin
report_clock_latency -clocks core_clock -digits 1
set latency_text [sta::redirect_string_end]
if { [regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $latency_text -> low high] } {
  puts $out "clock_latency_min $low"
  puts $out "clock_latency_max $high"
} else {
  puts $out "clock_latency_min none"
  puts $out "clock_latency_max none"
}
puts $out "time_unit [sta::unit_scale_abbreviation time][sta::unit_suffix time]"

close $out
puts "Layout figures written to $report_file"
