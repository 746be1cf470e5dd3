# Hooked after the flow's final report, which gives slack over all corners only. Writes the
# worst setup and hold slack of each corner and the signal nets left without a wire.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set ends [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1 -sort_by_slack]
    if { [llength $ends] == 0 } {
      puts $report "$corner $check no timed path"
    } else {
      puts $report "$corner $check worst slack [sta::format_time [[lindex $ends 0] slack] 1] ps"
    }
  }
}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] == "SIGNAL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1
       && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"
close $report

# every port must have its input or output delay
sta::redirect_file_begin $::env(REPORTS_DIR)/6_port_delays.rpt
set delays_set [check_setup -verbose -no_input_delay -no_output_delay]
sta::redirect_file_end
set report [open $::env(REPORTS_DIR)/6_corners.rpt a]
puts $report "port delays [expr {$delays_set ? {complete} : {missing}}]"
close $report
