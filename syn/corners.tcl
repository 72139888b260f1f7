# worst setup, hold, recovery and removal slack at every corner, and the signal nets left
# without a route
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

proc worst_slack {args} {
  set worst none
  foreach path [find_timing_paths {*}$args -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# The reset checks are read from the paths that end at the asynchronous pins, so a unit whose
# checks are still cut, or that has no such pin, reports none.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  puts $report "$corner setup [worst_slack -path_delay max -corner $corner]"
  puts $report "$corner hold [worst_slack -path_delay min -corner $corner]"
  foreach {check delay} {recovery max removal min} {
    set worst none
    if {[llength $async_pins] > 0} {
      set worst [worst_slack -to $async_pins -path_delay $delay -corner $corner]
    }
    puts $report "$corner $check $worst"
  }
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report
