#!/usr/bin/env bash
# Lays out every unit of the hub alone at the pnr size, or the designs named by DDB_TOP, and reports each layout.
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
size=${DDB_SIZE:-pnr}
build=${BUILD:-$root/build}
stage=${PNR_STAGE:-finish}

# one entry per unit instantiated in ddb_hub, the child links laid out once as ddb_link
units="ddb_reset_sync ddb_csr ddb_timeout ddb_failover ddb_result_table ddb_reconfig ddb_arrival_port
  ddb_link_pair ddb_link ddb_event_sched ddb_group_engine ddb_fold_seq ddb_release_fanout"
tops=${DDB_TOP:-$units}

for top in $tops; do
  if [[ $top == ddb_hub && $size != pnr ]]; then
    echo "pnr: the hub is laid out at the pnr size only"
    exit 1
  fi
done

summary=()
failed=0
for top in $tops; do
  work=$build/pnr-$top-$size
  logs=$work/logs/asap7/$top/base
  reports=$work/reports/asap7/$top/base
  mkdir -p "$work"
  echo "pnr: $top"

  # a layout is made from scratch, so that a report never comes from an earlier run
  rm -rf "$work/logs" "$work/reports" "$work/results" "$work/objects"
  start=$(date +%s)
  /usr/bin/time -f '%M' -o "$work/peak_kb" \
    make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DDB_TOP="$top" DDB_SIZE="$size" \
    WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}" "$stage" >"$work/flow.log" 2>&1
  status=$?
  minutes=$((($(date +%s) - start + 59) / 60))
  peak=$(tail -n 1 "$work/peak_kb" 2>/dev/null | awk '{ printf "%.1f", $1 / 1048576 }')

  if [[ $status != 0 ]]; then
    result="flow failed (see $work/flow.log)"
    tail -n 20 "$work/flow.log"
  elif [[ $stage != finish ]]; then
    result="stopped after $stage, and the layout report needs the finished flow"
    status=1
  else
    python3 "$root/syn/pnr_report.py" "$reports" "$logs" | tee "$work/pnr_report.txt"
    status=${PIPESTATUS[0]}
    result=$(tail -n 1 "$work/pnr_report.txt")
  fi
  [[ $status == 0 ]] || failed=1
  summary+=("$top: $result, $minutes min, peak ${peak:-unknown} GB")
done

echo "pnr summary"
printf '  %s\n' "${summary[@]}"
exit $failed
