# one clock, times in ps as in the ASAP7 libraries
# A run may set clock_period beforehand to time the design against a tighter clock, with the
# port delays scaled alike.
if {![info exists clock_period]} {
  set clock_period 2959
}
set io_delay_max [expr {0.25 * $clock_period}]
set io_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# every port but the clock
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $io_delay_max $timed_inputs
set_input_delay -clock clk -min $io_delay_min $timed_inputs
set_output_delay -clock clk -max $io_delay_max [all_outputs]
set_output_delay -clock clk -min $io_delay_min [all_outputs]

# Recovery at the asynchronous reset pins is cut, because the reset net is not buffered
# before placement and its timing means nothing until the reset tree is built. The reset
# synchronizer's data pins and every other data pin stay timed.
set_false_path -to [all_registers -async_pins]

# The library's own slew limit, set on the design so that synthesis buffers wide nets itself
# rather than leaving them to layout, and the timing report sees them buffered.
set_max_transition 320 [current_design]
