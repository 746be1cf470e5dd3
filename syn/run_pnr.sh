#!/usr/bin/env bash
# Lays out the hub at the pnr size from its flat netlist, or the unit DDB_TOP alone, and reports the layout.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
top=${DDB_TOP:-ddb_hub}
size=${DDB_SIZE:-pnr}
if [[ $top == ddb_hub && $size != pnr ]]; then
  echo "pnr: the hub is laid out at the pnr size only"
  exit 1
fi
stage=${PNR_STAGE:-finish}
work=${BUILD:-$root/build}/pnr-$top-$size
mkdir -p "$work"

make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DDB_TOP="$top" DDB_SIZE="$size" \
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-$(nproc)}" "$stage"
if [[ $stage != finish ]]; then
  echo "pnr: stopped after $stage, and the layout report needs the finished flow"
  exit 1
fi
python3 "$root/syn/pnr_report.py" "$work/reports/asap7/$top/base" "$work/logs/asap7/$top/base"
