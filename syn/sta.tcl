# Unit static timing at the slow corner

set top $::env(SYN_TOP)
set out $::env(SYN_OUT)

# Read the slow-corner libraries and the netlist
puts "sta: $top: reading libraries"
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
puts "sta: $top: reading netlist"
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc $::env(SYN_SDC)

# Refuse a netlist with nothing clocked, unless the module has no clock. A
# tile without a clock is timed from its inputs to its outputs, against the
# budgets of both sides.
if {[llength [all_registers]] == 0} {
  if {[llength [get_ports -quiet clk]] > 0} {
    puts "sta: $top: no registers found"
    exit 1
  }
  puts "sta: $top: no clock port, timing the paths from the inputs to the outputs"
}
set clocked [llength [all_registers -edge_triggered -clock clk]]
if {$clocked != [llength [all_registers -edge_triggered]]} {
  puts "sta: $top: some registers are not on clk"
  exit 1
}

# Write the full reports
puts "sta: $top: timing"
report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} \
  -digits 1 > $out/sta.rpt
report_checks -path_delay max -slack_max 0 -group_path_count 100000 \
  -endpoint_path_count 1 -format end > $out/violators.rpt
report_tns -digits 1 >> $out/sta.rpt
report_wns -digits 1 >> $out/sta.rpt

# Summarize the worst setup path
set paths [find_timing_paths -path_delay max -group_path_count 1]
if {[llength $paths] == 0} {
  puts "sta: $top: no constrained path"
  exit 1
}
set worst [lindex $paths 0]
set slack [get_property $worst slack]
set start [get_full_name [get_property $worst startpoint]]
set end [get_full_name [get_property $worst endpoint]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set failing [llength [find_timing_paths -path_delay max -slack_max 0 \
  -group_path_count 100000 -endpoint_path_count 1]]

# Summarize the worst path between registers, free of the port budget
set inner {}
if {[llength [all_registers]] > 0} {
  set inner [find_timing_paths -path_delay max -group_path_count 1 \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]]
}
if {[llength $inner] > 0} {
  set inner_path [lindex $inner 0]
  set inner_slack [format %.1f [get_property $inner_path slack]]
  set inner_start [get_full_name [get_property $inner_path startpoint]]
  set inner_end [get_full_name [get_property $inner_path endpoint]]
} else {
  set inner_slack none
  set inner_start none
  set inner_end none
}

set summary [open $out/timing.txt w]
puts $summary "wns_ps [format %.1f [expr {$slack < 0 ? $slack : 0}]]"
puts $summary "worst_slack_ps [format %.1f $slack]"
puts $summary "tns_ps [format %.1f $tns]"
puts $summary "failing_endpoints $failing"
puts $summary "start $start"
puts $summary "end $end"
puts $summary "inner_slack_ps $inner_slack"
puts $summary "inner_start $inner_start"
puts $summary "inner_end $inner_end"

# Summarize the worst path into each module that kept its hierarchy
set data_pins [all_registers -data_pins]
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set ends {}
  foreach pin $data_pins {
    if {[string first "$name/" [get_full_name $pin]] == 0} {
      lappend ends $pin
    }
  }
  if {[llength $ends] > 0} {
    set path [lindex [find_timing_paths -path_delay max -to $ends -group_path_count 1] 0]
    set module_slack [format %.1f [get_property $path slack]]
    set module_start [get_full_name [get_property $path startpoint]]
    puts $summary "module $name $module_slack $module_start"
    puts "sta: $top: worst slack into $name $module_slack ps from $module_start"
  }
}
# Summarize the worst path into and out of the instances of each abstract
if {[info exists ::env(SYN_BOX_LIST)] && $::env(SYN_BOX_LIST) ne ""} {
  set handle [open $::env(SYN_BOX_LIST)]
  set types [split [string trim [read $handle]] "\n"]
  close $handle
  foreach type $types {
    set ins {}
    set outs {}
    set buses {}
    foreach cell [get_cells *] {
      if {[get_property $cell ref_name] ne $type} {
        continue
      }
      foreach pin [get_pins -of_objects $cell] {
        if {[get_property $pin direction] eq "input"} {
          lappend ins $pin
          dict lappend buses [regsub {\[[0-9]+\]$} [get_property $pin lib_pin_name] ""] $pin
        } else {
          lappend outs $pin
        }
      }
    }
    if {[llength $ins] == 0} {
      puts "sta: $top: no instance of $type"
      exit 1
    }
    foreach {side pins option} [list into $ins -to from $outs -through] {
      set paths [find_timing_paths -path_delay max $option $pins -group_path_count 1]
      if {[llength $paths] == 0} {
        puts $summary "abstract $type $side none"
        continue
      }
      set path [lindex $paths 0]
      set box_slack [format %.1f [get_property $path slack]]
      set box_start [get_full_name [get_property $path startpoint]]
      set box_end [get_full_name [get_property $path endpoint]]
      puts $summary "abstract $type $side $box_slack $box_start $box_end"
      puts "sta: $top: worst slack $side $type $box_slack ps, $box_start to $box_end"
    }

    # Give the worst path into each input bus of the abstract
    dict for {bus pins} $buses {
      set paths [find_timing_paths -path_delay max -to $pins -group_path_count 1]
      if {[llength $paths] == 0} {
        continue
      }
      set path [lindex $paths 0]
      set bus_slack [format %.1f [get_property $path slack]]
      set bus_start [get_full_name [get_property $path startpoint]]
      puts $summary "abstract_input $type $bus $bus_slack $bus_start"
      puts "sta: $top: worst slack into $type $bus $bus_slack ps from $bus_start"
    }
  }
}

# Summarize the worst path into each register stage named by its prefix
if {[info exists ::env(SYN_STAGES)]} {
  foreach prefix $::env(SYN_STAGES) {
    set ends {}
    foreach pin $data_pins {
      foreach name [split $prefix |] {
        if {[string first $name [get_full_name $pin]] == 0} {
          lappend ends $pin
          break
        }
      }
    }
    if {[llength $ends] == 0} {
      puts "sta: $top: no register named $prefix*"
      exit 1
    }
    set path [lindex [find_timing_paths -path_delay max -to $ends -group_path_count 1] 0]
    set stage_slack [format %.1f [get_property $path slack]]
    set stage_start [get_full_name [get_property $path startpoint]]
    puts $summary "stage $prefix $stage_slack $stage_start"
    puts "sta: $top: worst slack into $prefix* $stage_slack ps from $stage_start"
  }
}

# Mark the summary complete, so that a run stopped above gives no figure
puts $summary "complete 1"
close $summary

puts "sta: $top: worst slack [format %.1f $slack] ps, $failing failing endpoints"
puts "sta: $top: from $start"
puts "sta: $top: to $end"
puts "sta: $top: worst slack between registers $inner_slack ps"
exit 0
