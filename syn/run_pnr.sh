#!/usr/bin/env bash
# Takes the hub at the pnr size, or the unit DDB_TOP at DDB_SIZE, through the OpenROAD flow up to PNR_STAGE.
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
top=${DDB_TOP:-ddb_hub}
size=${DDB_SIZE:-pnr}
stage=${PNR_STAGE:-finish}
if [[ $top == ddb_hub && $size != pnr ]]; then
  echo "pnr: the hub is laid out at the pnr size only"
  exit 1
fi
work=${BUILD:-$root/build}/pnr-$top-$size
mkdir -p "$work"
flow="make -C $work -f $FLOW_HOME/Makefile DESIGN_CONFIG=$root/syn/config.mk DDB_TOP=$top DDB_SIZE=$size WORK_HOME=$work NUM_CORES=${NUM_CORES:-3}"

$flow "$stage"

case $stage in
  cts) result=4_cts ;;
  finish) result=6_final ;;
  *)
    echo "pnr: no corner report after stage $stage"
    exit 1
    ;;
esac
$flow run RUN_SCRIPT="$root/syn/pnr_report.tcl" DDB_STAGE="$result" RUN_LOG_NAME_STEM="pnr_$stage"
