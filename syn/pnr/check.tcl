# Check a routed run at both corners

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Read the extracted parasitics, which the slacks below depend on
set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "check: no extracted parasitics in $spef"
  exit 1
}
read_spef $spef

set out [open $::env(REPORTS_DIR)/6_check.rpt w]

# Worst slack at each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    puts $out [format "slack %s %s %.1f ps" $corner $check [expr {$slack * 1e12}]]
  }
}

# Count standard cells and their area, without fill and tap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] ne "CORE"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $out [format "cells %d area %.1f um2" $cells $area]

# Count nets that connect two or more pins and have no wire. Clock tree
# synthesis marks the nets it builds as CLOCK, so only the supply nets are
# left out.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "nets $nets unrouted $unrouted"

# Check that every supply pin reaches the grid, the tiles of a parent
# included, since the count above leaves out the supply nets
foreach net {VDD VSS} {
  if {[catch {check_power_grid -net $net} message]} {
    puts "check: $net: $message"
    puts $out "supply $net unconnected"
  } else {
    puts $out "supply $net connected"
  }
}
close $out
puts "check: wrote $::env(REPORTS_DIR)/6_check.rpt"
