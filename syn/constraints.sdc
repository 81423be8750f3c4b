# Unit timing constraints

# Product clock, 480.77 MHz
set clk_period 2080
set io_fraction 0.2

create_clock -name clk -period $clk_period [get_ports clk]

# Budget a fifth of the period outside the unit
set_input_delay [expr {$clk_period * $io_fraction}] -clock clk [all_inputs -no_clocks]
set_output_delay [expr {$clk_period * $io_fraction}] -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# The reset is not buffered before placement, so only data pins are timed
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
