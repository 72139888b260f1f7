# words: top, file list, constraints, output folder, then the Liberty files with the cell
# libraries ahead of the macros, because the first file sets the units
lassign $argv top file_list sdc_file out_dir
set liberty_files [lrange $argv 4 end]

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

set_thread_count 8
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $liberty_files
set_design_rules -same_polarity
read_rtl -top $top {*}[list_sources $file_list]
link_design $top
read_sdc $sdc_file
synthesize -effort high -goal speed

file mkdir $out_dir
write_verilog $out_dir/$top.v
report_worst_slack -max
report_tns -max
report_checks -path_count 5 -format full
report_design_area
stat
report_memories
