# A unit laid out alone meets its neighbours at its ports, and their registers sit on the same
# clock tree. The port delays are therefore moved by the mean clock arrival at the unit's own
# registers once its tree is built, and the timing repair that the flow skipped runs after it.
set arrival_sum 0.0
set sink_count 0
foreach pin [all_registers -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if {$arrival ne "" && $arrival ne "INF"} {
    set arrival_sum [expr {$arrival_sum + $arrival}]
    incr sink_count
  }
}
if {$sink_count == 0} {
  error "no clock arrival at any register"
}
set io_latency [expr {$arrival_sum / $sink_count}]
puts "port delays moved by the mean clock arrival of [format %.1f $io_latency] ps at\
  $sink_count registers"
source [file join [file dirname [info script]] hoh_ofdmrx.sdc]
set_propagated_clock [all_clocks]
estimate_parasitics -placement

repair_timing_helper
detailed_placement
check_placement -verbose
