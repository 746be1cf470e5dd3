#!/usr/bin/env bash
# usage: run_proof.sh <folder> <run>, where <run> is a .sby file of dv/formal or <file>_<task>
set -u

folder=$1
run=$2

if [ -f "dv/formal/$run.sby" ]; then
  file=dv/formal/$run.sby
  task=""
else
  file=dv/formal/${run%%_*}.sby
  task=${run#*_}
fi

# abc can hang when TERM is unset and TMPDIR is long, as it may be under CI
export TMPDIR=/tmp

start=$SECONDS
sby -f -d "$folder/$run" "$file" $task >"$folder/$run.log" 2>&1
status=$?
elapsed=$((SECONDS - start))

if [ $status -eq 0 ] && grep -q 'DONE (PASS' "$folder/$run.log"; then
  echo "formal $run passed in $elapsed s"
else
  echo "formal $run FAILED in $elapsed s, see $folder/$run.log"
  exit 1
fi
