# Layout timing constraints

# Product clock, 480.77 MHz
set clk_period 2080
create_clock -name clk -period $clk_period [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Time the ports from the clock at one of the run's own registers. In the
# parent, clock tree synthesis delivers the clock early to each tile by the
# insertion delay in its abstract, so the registers on both sides of a tile
# port see the same latency, and the units at the top are balanced the same
# way. A port timed from the ideal clock would show the insertion delay as a
# hold violation at every input: upd-host, whose die is sized by its 5,469
# pins, has about 300 ps of it and ran out of hold buffers. Before clock tree
# synthesis the reference pin is ideal as well.
set reference {}
set pins [dict create]
foreach pin [all_registers -edge_triggered -clock_pins] {
  dict set pins [get_full_name $pin] $pin
}
if {[dict size $pins] > 0} {
  set reference [list -reference_pin [dict get $pins [lindex [lsort [dict keys $pins]] 0]]]
}

# Inputs: a fifth of the period is left for the logic of the unit in front,
# as in unit synthesis. At least the fast-corner clock-to-output of a flop is
# assumed, since that unit can drive a port straight from a register.
set_input_delay -max 416 -clock clk {*}$reference $inputs
set_input_delay -min 20 -clock clk {*}$reference $inputs

# Outputs: a fifth of the period goes to the logic of the next unit. The
# next unit can register a port directly, so the minimum is its flop's hold
# time at the fast corner, given as a negative delay.
set_output_delay -max 416 -clock clk {*}$reference $outputs
set_output_delay -min -10 -clock clk {*}$reference $outputs

# Drive and load: a small buffer of the neighbouring unit on each side
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 1.0 $outputs
