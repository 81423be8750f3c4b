# Input setup and load of a timed tile, for its model in a parent run

set top $::env(SYN_TOP)

# Read the tile as sta.tcl times it
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc $::env(SYN_SDC)

set ports {}
foreach name $::env(SYN_IO_PORTS) {
  set ports [concat $ports [get_ports $name*]]
}
if {[llength $ports] == 0} {
  puts "tile_io: $top: no ports match $::env(SYN_IO_PORTS)"
  exit 1
}

# Take the latest arrival at the ports that still meets the worst path
set paths [find_timing_paths -path_delay max -from $ports -group_path_count 1]
if {[llength $paths] == 0} {
  puts "tile_io: $top: no path from the ports"
  exit 1
}
set path [lindex $paths 0]
set slack [get_property $path slack]
if {![info exists ::clk_period] || ![info exists ::io_fraction]} {
  puts "tile_io: $top: the constraints set no clk_period or io_fraction"
  exit 1
}
set input_delay [expr {$::clk_period * $::io_fraction}]
set setup [expr {$::clk_period - $input_delay - $slack}]

# Take the largest pin load on one port
set cap_max 0.0
foreach port $ports {
  set ::port_name [get_full_name $port]
  with_output_to_variable text {
    report_net -digits 4 $::port_name
  }
  if {[regexp {Pin capacitance: ([0-9.]+)(?:-([0-9.]+))?} $text -> low high]} {
    set cap [expr {$high eq "" ? $low : $high}]
    if {$cap > $cap_max} {
      set cap_max $cap
    }
  }
}
if {$cap_max == 0.0} {
  puts "tile_io: $top: no pin load found"
  exit 1
}

set out [open $::env(SYN_OUT) w]
puts $out "setup_ps [format %.1f $setup]"
puts $out "cap_ff [format %.4f $cap_max]"
puts $out "slack_ps [format %.1f $slack]"
puts $out "start [get_full_name [get_property $path startpoint]]"
close $out
puts "tile_io: $top: worst slack [format %.1f $slack] ps from the ports, setup [format %.1f $setup] ps, load [format %.4f $cap_max] fF"
exit 0
