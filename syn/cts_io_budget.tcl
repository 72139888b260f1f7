# A unit laid out alone meets its neighbours at its ports, and their registers sit on the same
# clock tree. The port delays are therefore counted from the clock at one of the unit's own
# registers once its tree is built, and the timing repair that the flow skipped runs after it.
# The register is the one nearest the mean arrival. A reference pin gives every corner its own
# arrival, where a fixed offset taken at the slow corner would overconstrain output hold at the
# fast one.
set arrivals {}
set arrival_sum 0.0
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival ne "" && $arrival ne "INF"} {
    lappend arrivals [list $pin $arrival]
    set arrival_sum [expr {$arrival_sum + $arrival}]
  }
}
if {[llength $arrivals] == 0} {
  error "no clock arrival at any register"
}
set io_mean [expr {$arrival_sum / [llength $arrivals]}]
set io_reference {}
foreach entry $arrivals {
  lassign $entry pin arrival
  if {$io_reference eq {} || abs($arrival - $io_mean) < abs([lindex $io_reference 1] - $io_mean)} {
    set io_reference $entry
  }
}
lassign $io_reference io_pin io_arrival
puts "port delays counted from [get_full_name $io_pin] at [format %.1f $io_arrival] ps, mean\
  [format %.1f $io_mean] ps at [llength $arrivals] registers"

# The reset net has been buffered since placement, so recovery and removal are timed from here
# on.
set reset_timed 1
unset_path_exceptions -to [all_registers -async_pins]

source [file join [file dirname [info script]] hoh_ofdmrx.sdc]
set_input_delay -clock clk -reference_pin $io_pin -max $input_delay_max $timed_inputs
set_input_delay -clock clk -reference_pin $io_pin -min $input_delay_min $timed_inputs
set_output_delay -clock clk -reference_pin $io_pin -max $output_delay_max [all_outputs]
set_output_delay -clock clk -reference_pin $io_pin -min $output_delay_min [all_outputs]
set_propagated_clock [all_clocks]
estimate_parasitics -placement

repair_timing_helper
detailed_placement
check_placement -verbose
