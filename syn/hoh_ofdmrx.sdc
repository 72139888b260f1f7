# one clock, times in ps as in the ASAP7 libraries
# A run may set clock_period beforehand to time the design against a tighter clock, with the
# port delays scaled alike.
if {![info exists clock_period]} {
  set clock_period 2959
}

# skew allowed between the clocks of two units, and the share of the period left to an output
set unit_skew 40
set output_share 0.35

# An output must arrive within its share and change no sooner than the skew after its edge. An
# input may take the rest of the period less the skew, and may change at the edge, so two
# neighbours' budgets sum to the period less the skew and their hold windows overlap by it.
set output_delay_max [expr {(1 - $output_share) * $clock_period}]
set output_delay_min [expr {-$unit_skew}]
set input_delay_max [expr {$output_share * $clock_period + $unit_skew}]
set input_delay_min 0

create_clock -name clk -period $clock_period [get_ports clk]

# every port but the clock
set timed_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_delay_max $timed_inputs
set_input_delay -clock clk -min $input_delay_min $timed_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# whole build or one unit alone, by the top's name (synthesis gives the design as an object,
# layout as its name)
set design_name [current_design]
if {![string match hoh_* $design_name]} {
  set design_name [get_name $design_name]
}
set whole_build [expr {$design_name in {hoh_scanner_top hoh_receiver_top}}]

if {$whole_build} {
  set_clock_uncertainty -setup $unit_skew [get_clocks clk]
} else {
  # A handshake that follows an input in the same cycle cannot meet both port budgets in a
  # unit alone, so its setup is cut here and timed in the whole build, which sees both ends.
  # Its hold stays covered, because the driver holds its output for the skew and the path
  # adds a delay of zero or more.
  set_false_path -setup -from $timed_inputs -to [all_outputs]
}

# Recovery and removal at the asynchronous reset pins are cut in synthesis, where the reset
# net is not buffered. The layout lifts the cut after the clock tree and sets reset_timed, so
# that its second read of this file does not cut them again.
if {![info exists reset_timed] || !$reset_timed} {
  set_false_path -to [all_registers -async_pins]
}

# The library's own slew limit, set on the design so that synthesis buffers wide nets itself
# rather than leaving them to layout, and the timing report sees them buffered.
set_max_transition 320 [current_design]
