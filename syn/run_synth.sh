#!/usr/bin/env bash
# Synthesizes the hub flat, which is checked and placed, and again with its hierarchy kept, which gives cells per unit.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
size=${DDB_SIZE:-full}
build=${BUILD:-$root/build}

# one synthesis at a time, $1 names the run and $2 is SYNTH_HIERARCHICAL
synthesize() {
  work=$build/synth-$size-$1
  mkdir -p "$work"
  flow="make -C $work -f $FLOW_HOME/Makefile DESIGN_CONFIG=$root/syn/config.mk DDB_SIZE=$size WORK_HOME=$work NUM_CORES=${NUM_CORES:-$(nproc)} SYNTH_HIERARCHICAL=$2"
  $flow synth
  results=$work/results/asap7/ddb_hub/base
  reports=$work/reports/asap7/ddb_hub/base
}

synthesize flat 0
libs=$($flow print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
[[ -n $libs ]] || { echo "synth: could not read the slow-corner Liberty list from the flow"; exit 1; }
macros=$($flow print-DDB_MACROS 2>/dev/null | sed -n 's/^DDB_MACROS: //p')
[[ -n $macros ]] || { echo "synth: could not read the macro list from the flow configuration"; exit 1; }
if [[ -n ${SYNTH_PATHS:-} ]]; then
  export DDB_PATHS=$reports/synth_paths.txt DDB_PATH_SLACK=${SYNTH_PATHS}
fi
DDB_LIBS=$libs DDB_NETLIST=$results/1_2_yosys.v DDB_SDC=$results/1_2_yosys.sdc \
  sta -no_init -exit "$root/syn/synth_sta.tcl" >"$reports/synth_sta.txt" 2>&1 ||
  { echo "synth: timing run failed, see $reports/synth_sta.txt"; exit 1; }
flat_stat=$reports/synth_stat.txt
flat_sta=$reports/synth_sta.txt

synthesize hier 1
python3 "$root/syn/report.py" units "$reports/synth_stat.txt" | tee "$reports/synth_units.txt"
python3 "$root/syn/report.py" flat "$flat_stat" "$flat_sta" "$macros" | tee "$build/synth-$size-flat/synth_summary.txt"
