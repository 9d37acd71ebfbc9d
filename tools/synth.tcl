# Synthesis of one top at the slow corner
# usage: gatesyn tools/synth.tcl TOP "FILE_LISTS" "PARAMETERS" SDC OUT_DIR
# Environment: PDK_ROOT, SYNTH_THREADS, SYNTH_MEM_MAX_BITS, SYNTH_STAGES

lassign $argv top lists params sdc out
set kit $env(PDK_ROOT)/ihp-sg13g2/libs.ref

# Expand file lists, whose paths count from the current folder
proc list_files {list} {
  set files {}
  set handle [open $list]
  set words [regsub -all -line {(#|//).*$} [read $handle] {}]
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend files {*}[list_files [lindex $words $i]]
    } else {
      lappend files $word
    }
  }
  return $files
}

set sources {}
foreach item $lists {
  if {[string match *.f $item]} {
    lappend sources {*}[list_files $item]
  } else {
    lappend sources $item
  }
}

# Read the cells first, since the first library sets the units
read_liberty $kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty {*}[lsort [glob $kit/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib]]

# Give the wire model from the layers, not the library
read_lef $kit/sg13g2_stdcell/lef/sg13g2_tech.lef $kit/sg13g2_stdcell/lef/sg13g2_stdcell.lef
read_lef {*}[lsort [glob $kit/sg13g2_sram/lef/RM_IHPSG13_*.lef]]

set rtl_options [list -top $top]
foreach param $params {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options $sources

# Registers keep their polarity, because the equivalence check pairs them by name
set_design_rules -same_polarity
set_thread_count [expr {[info exists env(SYNTH_THREADS)] ? $env(SYNTH_THREADS) : 1}]
if {[info exists env(SYNTH_MEM_MAX_BITS)] && $env(SYNTH_MEM_MAX_BITS) ne ""} {
  set_memory_limit $env(SYNTH_MEM_MAX_BITS)
}

read_sdc -read_dir [file dirname $sdc] $sdc
puts "synth: $top read, [llength $sources] sources"

# Keep the inner stages where the netlist is to be proved against the RTL
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  synthesize -stages $env(SYNTH_STAGES)
} else {
  synthesize
}

# Report the paths behind the estimate of the layout, which counts the buffer trees that
# layout adds, and area. Paths by ideal clocks and unbuffered wires are kept for reference.
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/area.rpt
report_checks -path_count 50 -format end -digits 3 > $out/timing_ideal.rpt

write_netlist $out/$top.v
