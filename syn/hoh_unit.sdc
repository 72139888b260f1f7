# one clock, times in ps as in the ASAP7 libraries
set clock_period 2959
set io_delay_max [expr {0.25 * $clock_period}]
set io_delay_min 20

create_clock -name clk -period $clock_period [get_ports clk]

# data ports
# The reset is not buffered before placement, so it is cut from timing here and timed as a
# recovery path once the reset tree exists.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max $io_delay_max $data_inputs
set_input_delay -clock clk -min $io_delay_min $data_inputs
set_output_delay -clock clk -max $io_delay_max [all_outputs]
set_output_delay -clock clk -min $io_delay_min [all_outputs]
set_false_path -from [get_ports rst_n]
