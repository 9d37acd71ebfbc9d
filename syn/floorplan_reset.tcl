# Monzonite-PP reset pins during floorplan

# Leave the asynchronous reset pins of the registers untimed until placement has buffered the
# reset tree. Unbuffered, the synchronized reset reaches thousands of pins, and floorplan repair
# would upsize cells along it for a delay that buffering removes anyway. The same file runs again
# after floorplan and takes the exception back before the constraints are written for placement.
# The pins are found again there, because repair may have swapped the cells that held them.
if {![info exists ::mzp_reset_untimed]} {
  set reset_pins [get_pins -hierarchical -quiet */RESET_B]
  puts "floorplan: [llength $reset_pins] reset pins untimed until placement"
  set_false_path -through $reset_pins
  set ::mzp_reset_untimed 1
} else {
  unset_path_exceptions -through [get_pins -hierarchical -quiet */RESET_B]
  unset ::mzp_reset_untimed
  puts "floorplan: reset pins timed again"
}
