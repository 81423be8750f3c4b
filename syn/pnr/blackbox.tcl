# Black-box instances without parameters

# The slang front end keeps every parameter on a black-boxed instance,
# including the localparams of the include files, and OpenSTA refuses a
# parameter list on an instance in the netlist. The tile was laid out with
# the parameters of its parent, so they are removed here.
foreach module $::env(SYNTH_BLACKBOXES) {
  set dump [tee -q -s result.string dump t:$module]

  # Collect the value of each parameter on every instance
  set values [dict create]
  set instances 0
  foreach line [split $dump "\n"] {
    if {[regexp {^\s*cell \S+ (\S+)} $line -> cell]} {
      incr instances
    } elseif {[regexp {^\s*parameter \\(\S+) (.*)$} $line -> name value]} {
      dict lappend values $name $value
    }
  }
  puts "blackbox: $module, $instances instances, [dict size $values] parameters removed"

  # Warn where the instances differ, since one abstract stands for them all
  dict for {name list} $values {
    if {[llength [lsort -unique $list]] > 1 || [llength $list] < $instances} {
      puts "blackbox: warning, $module instances differ in parameter $name"
    }
    setparam -unset $name t:$module
  }
}
