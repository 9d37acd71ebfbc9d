# Monzonite-PP pin groups

# Collect the pins of each interface, named by the port without its bit index and
# without the _valid or _ready suffix of its handshake
set interfaces [dict create]
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {$name in {clk rst_n}} continue
  regsub {\[.*$} $name {} base
  regsub {_(valid|ready)$} $base {} interface
  dict lappend interfaces $interface $name
}

# Group an interface only where it fits on the shorter die edge at one pin per track
set block [ord::get_db_block]
set die [$block getDieArea]
set edge [ord::dbu_to_microns [expr {min([$die dx], [$die dy])}]]
set most_pins [expr {int($edge / 0.48 * 0.8)}]

dict for {interface pins} $interfaces {
  set count [llength $pins]
  if {$count > 1 && $count <= $most_pins} {
    set_io_pin_constraint -group -order -pin_names $pins
  } elseif {$count > $most_pins} {
    puts "io: $interface has $count pins, more than an edge holds, so it is not grouped"
  }
}
