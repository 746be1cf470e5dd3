foreach lib $::env(DDB_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DDB_NETLIST)
link_design ddb_hub
read_sdc $::env(DDB_SDC)

# The synchronized reset is one unbuffered net with thousands of loads until placement
# buffers it, so its paths are timed in the layout run and left out here.
set reset_flops [get_cells -quiet {u_reset_sync.sync_q*}]
if { [llength $reset_flops] == 0 } {
  puts "no reset synchronizer flops in the netlist"
  exit 1
}
set_false_path -from $reset_flops

# every port must have its input or output delay
if { ![check_setup -verbose -no_input_delay -no_output_delay] } {
  puts "ports without delays"
  exit 1
}

report_checks -path_delay max -format full_clock_expanded -digits 1
puts "worst_setup_slack [sta::format_time [sta::worst_slack_cmd max] 1]"

if { ![info exists ::env(DDB_PATHS)] } {
  exit
}

# Top-level instance of a pin, from the instance path that a flat cell name keeps. A few
# flops are renamed by the flow, and these take the name of the net at their D pin.
proc unit_of { pin } {
  set name [get_full_name $pin]
  if { [string first / $name] < 0 } {
    return port
  }
  if { [string match _*_/* $name] } {
    set data [get_pins -quiet "[file dirname $name]/D"]
    if { [llength $data] } {
      set name [get_full_name [get_nets -of_objects $data]]
    }
  }
  if { [regexp {^((?:g_\w+(?:\\?\[\d+\\?\])?\.)?u_\w+)\.} $name -> unit] } {
    return [string map {\\ {}} $unit]
  }
  return top
}

proc path_line { path_end } {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set slack [sta::format_time [$path_end slack] 1]
  return [list $slack [get_full_name $start] [get_full_name $end] [unit_of $start] [unit_of $end]]
}

set paths [open $::env(DDB_PATHS) w]
set limit $::env(DDB_PATH_SLACK)

# worst endpoint of each register or port bus
puts $paths "worst path of the 40 worst endpoint groups (indices taken as \[*\]): slack ps, startpoint, endpoint, units"
set groups {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 20000 -endpoint_path_count 1 -sort_by_slack] {
  lassign [path_line $path_end] slack start end start_unit end_unit
  set group [regsub -all {\[\d+\]} [regsub {(\$_\w+_)?/\w+$} $end {}] {[*]}]
  if { [dict exists $groups $group] } {
    continue
  }
  dict set groups $group 1
  puts $paths "$slack $start $end $start_unit -> $end_unit"
  if { [dict size $groups] == 40 } {
    break
  }
}

# worst path from each unit to every endpoint of another unit
set clocks {}
foreach pin [concat [all_registers -clock_pins] [get_pins -of_objects [get_cells -filter "ref_name =~ fake*"] -filter "name == clk"]] {
  dict lappend clocks [unit_of $pin] $pin
}
set crossing {}
dict for {unit members} $clocks {
  foreach path_end [find_timing_paths -from $members -path_delay max -group_path_count 1000000 -endpoint_path_count 1 -slack_max $limit] {
    set line [path_line $path_end]
    if { [lindex $line 4] ni [list $unit port] } {
      lappend crossing $line
    }
  }
}
puts $paths "\npaths between units with less than $limit ps slack: [llength $crossing]"
foreach line [lsort -real -index 0 $crossing] {
  lassign $line slack start end start_unit end_unit
  puts $paths "$slack $start $end $start_unit -> $end_unit"
}
close $paths
