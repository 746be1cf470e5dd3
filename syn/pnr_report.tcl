source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(DDB_STAGE)
load_design $stage.odb $stage.sdc

# routed parasitics after finish, placement estimates before
if { $stage == "6_final" } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}

# cell counts
set standard_cells 0
set clock_gates 0
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    lappend macros [$master getName]
  } elseif { [$master isCore] && ![$master isFiller] && ![string match TAPCELL* [$master getName]] } {
    incr standard_cells
    if { [string match ICG* [$master getName]] } {
      incr clock_gates
    }
  }
}
puts "pnr stage $stage"
puts "pnr standard_cells $standard_cells"
puts "pnr clock_gates $clock_gates"
puts "pnr macros [lsort $macros]"

# slack per corner
set failed 0
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    set ends [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1]
    if { [llength $ends] == 0 } {
      puts "pnr $corner $min_max has no timed path"
      exit 1
    }
    set slack [expr {[tcl::mathfunc::min {*}[lmap end $ends { $end slack }]] * 1e12}]
    set tns [expr {[sta::total_negative_slack_scene_cmd $corner $min_max] * 1e12}]
    puts [format "pnr %s %s worst_slack %.1f ps tns %.1f ps" $corner $min_max $slack $tns]
    if { $slack < 0 } {
      set failed 1
    }
  }
}

# placement legality and, once routed, router violations
if { [catch { check_placement } message] } {
  puts "pnr check_placement failed: $message"
  set failed 1
}
if { $stage == "6_final" } {
  set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
  if { ![file exists $drc_report] } {
    puts "pnr no router report $drc_report"
    exit 1
  }
  set handle [open $drc_report]
  set violations [regexp -all {violation type} [read $handle]]
  close $handle
  puts "pnr router_violations $violations"
  if { $violations > 0 } {
    set failed 1
  }
}

if { $failed } {
  puts "pnr failed"
  exit 1
}
puts "pnr passed"
