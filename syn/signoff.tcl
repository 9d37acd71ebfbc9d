# Monzonite-PP sign-off figures of a routed unit

# The flow sources this file inside a procedure, so the report channel is kept in a namespace
set report_file $::env(REPORTS_DIR)/6_signoff.rpt
set ::mzp_signoff [open $report_file w]
set report $::mzp_signoff

proc section {name} {
  puts $::mzp_signoff "\n== $name"
}

# Copy a report from a temporary file into the sign-off report
proc copy_report {file} {
  set handle [open $file]
  puts -nonewline $::mzp_signoff [read $handle]
  close $handle
  file delete $file
}

# Count logic cells apart from macros and physical-only cells
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getName] ni $physical_only} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set die [$block getDieArea]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]

section design
puts $report [format "cells %d" $cells]
puts $report [format "macros %d" $macros]
puts $report [format "cell_area_um2 %.0f" $cell_area]
puts $report [format "macro_area_um2 %.0f" $macro_area]
puts $report [format "die_area_um2 %.0f" $die_area]

section routing
puts $report "routed [expr {[design_is_routed] ? 1 : 0}]"

# Every port but the clock needs a minimum and a maximum delay
section constraints
set check_file $::env(REPORTS_DIR)/6_signoff_check.tmp
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  -loops > $check_file
copy_report $check_file

# Worst setup and hold path at each corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    section "$check $corner"
    set path_file $::env(REPORTS_DIR)/6_signoff_path.tmp
    report_checks -path_delay $delay -corner $corner -format full -digits 3 > $path_file
    copy_report $path_file
  }
}

close $report
puts "signoff: figures in $report_file"
