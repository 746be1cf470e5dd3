#!/usr/bin/env bash
# Builds and runs the runs of dv/tests.txt in the set named by $1 (ci, full or unit), or every run of
# the test named by $1.
# A run passes when it exits 0, prints a line starting with PASS and reports no %Error. Runs in the known set
# are run and reported but do not fail the suite.
# COVERAGE=1 builds with line and user coverage in a separate folder and has every run write its coverage
# data there, listed in runs.txt for dv/coverage/report.py.
set -u
selection=${1:-ci}
build=${BUILD:-build}/sim
jobs=${JOBS:-$(nproc)}
coverage_flags=""
coverage_sources=""
if [[ ${COVERAGE:-0} == 1 ]]; then
  build=${BUILD:-build}/coverage
  coverage_flags="--coverage-line --coverage-user dv/coverage/coverage.vlt"
  coverage_sources="-f dv/coverage/cover.f"
  rm -rf "$build/data"
  mkdir -p "$build/data"
fi
mkdir -p "$build"

defines_for() {
  case "$1" in
    nofp32) echo "-DDDB_NO_FP32" ;;
    nobackup) echo "-DDDB_NO_BACKUP" ;;
    minimal) echo "-DDDB_NO_FP32 -DDDB_NO_BACKUP" ;;
    pnr) echo "-DDDB_SIZE_PNR" ;;
    *) echo "" ;;
  esac
}

wanted() {
  case "$selection" in
    ci) [[ $1 == ci || $1 == known ]] ;;
    full) true ;;
    unit) [[ $2 == unit/* ]] ;;
    *) [[ $3 == "$selection" ]] ;;
  esac
}

declare -A built
runs=()

# build every bench the selection needs, one at a time with parallel compiles
while read -r topology test seed set; do
  [[ -z ${topology:-} || $topology == \#* ]] && continue
  wanted "$set" "$topology" "$test" || continue
  bench=${topology%@*}
  variant=default
  [[ $topology == *@* ]] && variant=${topology#*@}
  name=${bench//\//_}_$variant
  if [[ -z ${built[$name]:-} ]]; then
    if [[ $bench == unit/* ]]; then
      unit=${bench#unit/}
      sources="-f dv/unit/$unit/tb.f $coverage_sources"
      top=tb_$unit
    else
      sources="-f rtl/ddb_hub.f -f dv/formal/sva.f -f dv/tb/$bench.f $coverage_sources"
      top=tb_$bench
    fi
    echo "build $name"
    if verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique -j "$jobs" +incdir+rtl +incdir+dv/tb \
      -CFLAGS "-I$PWD/include" -MAKEFLAGS "OPT_SLOW=-O0" $coverage_flags $(defines_for "$variant") $sources \
      --top-module "$top" -Mdir "$build/$name" -o "V$top" >"$build/$name.build.log" 2>&1; then
      built[$name]=$build/$name/V$top
    else
      built[$name]=failed
      echo "  build failed, see $build/$name.build.log"
    fi
  fi
  runs+=("$topology $test $seed $set $name ${built[$name]}")
done <dv/tests.txt

# one run; prints its verdict line
run_one() {
  local topology=$1 test=$2 seed=$3 set=$4 name=$5 binary=$6
  local log=$build/$name.$test.$seed.log
  local coverage_args=()
  [[ -n $coverage_flags ]] && coverage_args=(+verilator+coverage+file+"$build/data/$name.$test.$seed.dat")
  local result=fail status note=""
  if [[ $binary != failed ]]; then
    timeout 600 "$binary" +TEST="$test" +SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 "${coverage_args[@]}" >"$log" 2>&1
    status=$?
    [[ $status -eq 0 ]] && grep -q "^PASS" "$log" && ! grep -q "^%Error" "$log" && result=pass
    [[ $status -eq 124 ]] && note=" (wall-clock time-out)"
  fi
  echo "$result $topology $test $seed $set $name $log$note"
}
export -f run_one
export build coverage_flags

# the runs go side by side, and their verdicts are read back in the order of dv/tests.txt
results=$build/results.txt
printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one >"$results.unsorted"
: >"$results"
for run in "${runs[@]}"; do
  read -r topology test seed set name _ <<<"$run"
  grep -m 1 -E "^[a-z]+ $topology $test $seed $set " "$results.unsorted" >>"$results" ||
    echo "fail $topology $test $seed $set $name (no verdict)" >>"$results"
done

passed=0
failed=0
known_failed=0
failures=()
while read -r result topology test seed set name log note; do
  [[ -n ${note:-} ]] && echo "  $topology $test $seed: $note"
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    echo "pass $topology $test $seed"
  elif [[ $set == known ]]; then
    known_failed=$((known_failed + 1))
    echo "known-issue fail $topology $test $seed"
  else
    failed=$((failed + 1))
    failures+=("$topology $test $seed")
    echo "FAIL $topology $test $seed (log $log)"
  fi
  [[ -n $coverage_flags ]] && echo "$name.$test.$seed $set $result" >>"$build/data/runs.txt"
done <"$results"

for failure in "${failures[@]}"; do echo "failed: $failure"; done
[[ $known_failed -gt 0 ]] && echo "$known_failed known-issue runs failed (listed in the README)"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
