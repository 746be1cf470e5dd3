#!/usr/bin/env bash
# Synthesizes the hub with the OpenROAD flow, times the netlist at the slow corner and reports cells per unit.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
size=${DDB_SIZE:-full}
work=${BUILD:-$root/build}/synth-$size
mkdir -p "$work"
flow="make -C $work -f $FLOW_HOME/Makefile DESIGN_CONFIG=$root/syn/config.mk DDB_SIZE=$size WORK_HOME=$work NUM_CORES=${NUM_CORES:-3}"

$flow synth
results=$work/results/asap7/ddb_hub/base
reports=$work/reports/asap7/ddb_hub/base
libs=$($flow print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
[[ -n $libs ]] || { echo "could not read the slow-corner Liberty list from the flow"; exit 1; }
macros=$($flow print-DDB_MACROS 2>/dev/null | sed -n 's/^DDB_MACROS: //p')
[[ -n $macros ]] || { echo "could not read the macro list from the flow configuration"; exit 1; }

cat >"$work/sta.tcl" <<TCL
foreach lib {$libs} { read_liberty \$lib }
read_verilog $results/1_2_yosys.v
link_design ddb_hub
read_sdc $results/1_2_yosys.sdc
# the synchronized reset is an unbuffered high-fanout net until placement, so its paths are timed in the layout run
set_false_path -from [get_cells {u_reset_sync.sync_q*}]
report_checks -path_delay max -format full_clock_expanded -digits 1
puts "worst_setup_slack [sta::format_time [sta::worst_slack_cmd max] 1]"
TCL
sta -no_init -exit "$work/sta.tcl" >"$reports/synth_sta.txt" 2>&1
python3 "$root/syn/report.py" "$reports/synth_stat.txt" "$reports/synth_sta.txt" "$macros" | tee "$reports/synth_units.txt"
