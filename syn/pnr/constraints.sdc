# Layout timing constraints

# Product clock, 480.77 MHz
set clk_period 2080
create_clock -name clk -period $clk_period [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# Inputs: a fifth of the period is left for the logic of the unit in front,
# as in unit synthesis. At least the fast-corner clock-to-output of a flop is
# assumed, since that unit can drive a port straight from a register.
set_input_delay -max 416 -clock clk $inputs
set_input_delay -min 20 -clock clk $inputs

# Outputs: a fifth of the period goes to the logic of the next unit. The
# next unit can register a port directly, so the minimum is its flop's hold
# time at the fast corner, given as a negative delay.
set_output_delay -max 416 -clock clk $outputs
set_output_delay -min -10 -clock clk $outputs

# Drive and load: a small buffer of the neighbouring unit on each side
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 1.0 $outputs
