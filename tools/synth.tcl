# words: top, file list, constraints, output folder, threads, effort, the wrapper instances
# whose own cells are not split into units (comma separated, or -), the clock period to
# synthesize for and a second period at which the netlist is reported, passed or failed (ps, or -
# for the period of the constraints and for none), then the Liberty files with the cell libraries ahead of the
# macros, because the first file sets the units
lassign $argv top file_list sdc_file out_dir threads effort wrappers synth_period check_period
set liberty_files [lrange $argv 9 end]
set wrappers [expr {$wrappers eq "-" ? {} : [split $wrappers ,]}]

proc list_sources {list_file} {
  set sources {}
  set handle [open $list_file r]
  set words [regexp -all -inline {\S+} [read $handle]]
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend sources {*}[list_sources [lindex $words $i]]
    } else {
      lappend sources $word
    }
  }
  return $sources
}

# The unit of a cell is the first kept instance on its path that is not a wrapper, without
# its generate scopes. Cells of a wrapper itself go to that wrapper.
proc unit_of {name wrappers top} {
  set unit $top
  foreach level [lrange [split $name /] 0 end-1] {
    set instance [lindex [split $level .] end]
    set unit $instance
    if {$instance ni $wrappers} {
      break
    }
  }
  return $unit
}

proc macro_bits {cell_name} {
  if {[regexp {_(\d+)x(\d+)$} $cell_name -> words width]} {
    return [expr {$words * $width}]
  }
  return 0
}

proc note_slack {unit_slack unit_end unit pin} {
  upvar $unit_slack slack $unit_end end
  set value [get_property $pin slack_max]
  if {![info exists slack($unit)] || $value < $slack($unit)} {
    set slack($unit) $value
    set end($unit) [get_full_name $pin]
  }
}

# figures by unit: worst setup slack at the unit's endpoints, cells, area, macros and their bits
proc report_units {wrappers top} {
  array set cells {}
  array set area {}
  array set macros {}
  array set bits {}
  array set slack {}
  array set end {}
  foreach cell [get_cells *] {
    set unit [unit_of [get_full_name $cell] $wrappers $top]
    incr cells($unit)
    set area($unit) [expr {[info exists area($unit)] ? $area($unit) : 0.0}]
    set area($unit) [expr {$area($unit) + [get_property $cell area]}]
    if {![info exists macros($unit)]} {
      set macros($unit) 0
      set bits($unit) 0
    }
    if {[get_property $cell is_macro]} {
      incr macros($unit)
      incr bits($unit) [macro_bits [get_property $cell ref_name]]
      foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
        note_slack slack end $unit $pin
      }
    }
  }
  foreach pin [all_registers -data_pins] {
    note_slack slack end [unit_of [get_full_name $pin] $wrappers $top] $pin
  }
  foreach port [all_outputs] {
    note_slack slack end $top $port
  }

  puts [format "%-20s %12s %10s %12s %7s %10s  %s" unit "slack (ps)" cells area macros "macro bits" \
    "worst endpoint"]
  foreach unit [lsort [array names cells]] {
    set worst [expr {[info exists slack($unit)] ? $slack($unit) : 1e30}]
    set worst_text [expr {$worst >= 1e29 ? "untimed" : [format %.1f $worst]}]
    set endpoint [expr {[info exists end($unit)] ? $end($unit) : "-"}]
    puts [format "%-20s %12s %10d %12.1f %7d %10d  %s" $unit $worst_text $cells($unit) $area($unit) \
      $macros($unit) $bits($unit) $endpoint]
  }

  # the worst path into each unit that misses the clock or meets it by less than 150 ps, the
  # margin under which a path is split in the RTL
  foreach unit [lsort [array names slack]] {
    if {$slack($unit) < 150} {
      set endpoint [get_pins -quiet $end($unit)]
      if {$endpoint eq ""} {
        set endpoint [get_ports $end($unit)]
      }
      puts "\nworst path into $unit"
      report_checks -to $endpoint -format full
    }
  }
}

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $liberty_files
set_design_rules -same_polarity

# Logic is optimized across module borders and only then grouped into the modules, so the
# kept hierarchy serves the figures by unit and costs no timing.
set_keep_hierarchy -all -across
read_rtl -top $top {*}[list_sources $file_list]
link_design $top
if {$synth_period ne "-"} {
  set clock_period $synth_period
}
read_sdc $sdc_file

# The inner stages guide the equivalence check of the unit's layout, and leave the netlist as it is.
set stage_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set stage_options [list -stages $::env(SYNTH_STAGES)]
}
synthesize -effort $effort -goal speed {*}$stage_options

file mkdir $out_dir
write_verilog $out_dir/$top.v

# A run with a second period was synthesized for the first and is reported, passed or failed at
# the second. The constraints are read in an interpreter of their own, so their output share is
# taken from the file.
set worst [worst_slack -max]
if {$check_period ne "-"} {
  puts "worst slack at the synthesis period of $synth_period ps [format %.1f $worst]"
  set clock_period $check_period
  read_sdc $sdc_file
}
set verdict [worst_slack -max]

report_worst_slack -max
report_tns -max
report_checks -path_count 5 -format full
report_design_area
stat -flat
report_memories
report_units $wrappers $top

# every failing endpoint, one line each, so that a round of fixes sees all of them
puts "\nfailing endpoints"
report_checks -path_count 4000 -slack_max 0 -format end

# one line for the run over every unit: slack at both periods, cells and area
if {$check_period ne "-"} {
  set cell_count 0
  set total_area 0.0
  foreach cell [get_cells *] {
    incr cell_count
    set total_area [expr {$total_area + [get_property $cell area]}]
  }
  puts "\nendpoints under [expr {$check_period - $synth_period}] ps of slack at $check_period ps"
  report_checks -path_count 4000 -slack_max [expr {$check_period - $synth_period}] -format end
  # Outputs that another unit reads should leave a register, or a small multiplexer of
  # registers. An output that arrives 300 ps or more after the clock edge is listed.
  set handle [open $sdc_file r]
  set constraints [read $handle]
  close $handle
  if {![regexp -line {^set output_share ([0-9.]+)$} $constraints -> output_share]} {
    error "$sdc_file sets no output_share"
  }
  set output_budget [expr {$output_share * $check_period - 300}]
  puts "\noutputs with logic behind their register"
  report_checks -to [all_outputs] -path_count 1000 -slack_max $output_budget -format end
  puts [format "unit line: %-20s %10.1f %10.1f %10d %12.1f" $top $worst $verdict $cell_count \
    $total_area]
}

if {$verdict < 0} {
  puts "timing: missed by [format %.1f [expr {-$verdict}]] ps"
  exit 1
}
puts "timing: met"
