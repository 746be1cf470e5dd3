#!/usr/bin/env bash
# Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs the run named in its test
# column. These are deliberate test bugs, never part of the product. A mutant is killed when its run fails
# (an assertion, a check or the cycle watchdog); a build error or a wall-clock time-out is not a kill.
# Rows whose test column is "eqy <module>" are proved equivalent to the original module with eqy instead,
# and rows whose test column is "waived: <reason>" are reported and not run. A survivor listed on a
# "# known survivor" line of the table is reported as a known issue and does not fail the run.
# Arguments select rows by id (bash dv/scripts/run_mutants.sh M01 M40), and no argument runs every row.
# An eqy row proves the module of its file with every module below it except the clock gate as a black box.
# Gold and gate share that RTL unchanged, and eqy still proves every input of a box equal. The clock gate is
# kept because it clocks the module's own registers. Without the boxes, the member registers below the
# arrival port add about 5,600 partitions to its proof.
# The rows run JOBS at a time, each with one job, and the simulated rows are built with the Verilator run-time
# library that is built once for all of them.
set -u
root=$PWD
work=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"
known_ids=" $(grep -P '^# known survivor\t' dv/mutants/mutants.tsv | cut -f2 | tr '\n' ' ') "

apply_mutant='
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[number - 1]
if text.strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
'

# one row; writes its verdict to <work>/<id>.verdict
mutant_one() {
  local id=$1 file line kind old new test copy
  IFS=$'\t' read -r _ file line kind old new test < <(grep -P "^$id\t" dv/mutants/mutants.tsv)
  local verdict=$work/$id.verdict
  if [[ $test == waived:* ]]; then
    echo "waived $id waived ($file:$line) ${test#waived: }" >"$verdict"
    return
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv include "$copy"/
  if ! python3 -c "$apply_mutant" "$copy/$file" "$line" "$old" "$new"; then
    echo "broken $id line gone ($file:$line)" >"$verdict"
    return
  fi
  if [[ $test == eqy\ * ]]; then
    local module=${test#eqy } copy_path sources side tree
    if [[ $module != "$(basename "$file" .sv)" ]]; then
      echo "broken $id names $module, not the module of $file" >"$verdict"
      return
    fi
    copy_path=$(realpath "$copy")
    sources=$(grep -v '^\s*$' rtl/ddb_hub.f | tr '\n' ' ')
    {
      for side in gold gate; do
        [[ $side == gold ]] && tree=$root || tree=$copy_path
        echo "[$side]"
        echo "read_slang --keep-hierarchy -D SYNTHESIS -I $tree/rtl $(for f in $sources; do printf '%s/%s ' "$tree" "$f"; done)--top $module"
        echo "prep -top $module"
        echo "blackbox =* =$module %d =ddb_clock_gate\$* %d"
        echo "flatten"
      done
      echo "[strategy sat]"
      echo "use sat"
      echo "depth 5"
    } >"$copy/equivalence.eqy"
    if (cd "$copy" && eqy -f -j 1 equivalence.eqy >eqy.log 2>&1) && grep -q "DONE (PASS" "$copy/eqy.log"; then
      echo "equivalent $id proved equivalent by eqy ($file:$line)" >"$verdict"
    else
      echo "survived $id NOT proved equivalent ($file:$line), see $copy/eqy.log" >"$verdict"
    fi
    return
  fi
  local topology name seed
  read -r topology name seed <<<"$test"
  printf '%s %s %s ci\n' "$topology" "$name" "$seed" >"$copy/dv/tests.txt"
  if (cd "$copy" && JOBS=1 BUILD=build RUNTIME=$runtime bash dv/scripts/run_tests.sh ci >run.log 2>&1); then
    if [[ $known_ids == *" $id "* ]]; then
      echo "known $id survived ($file:$line) by $test, a known issue listed in the table and the README" >"$verdict"
    else
      echo "survived $id SURVIVED ($file:$line) by $test" >"$verdict"
    fi
  elif grep -q "build failed" "$copy/run.log"; then
    echo "broken $id does not build ($file:$line)" >"$verdict"
  elif grep -q "wall-clock time-out" "$copy/run.log"; then
    echo "broken $id wall-clock time-out ($file:$line)" >"$verdict"
  else
    echo "killed $id killed by $test" >"$verdict"
  fi
  rm -rf "$copy/build/sim"
}
export -f mutant_one
runtime=$(cd "$work" && pwd)/runtime/sim/runtime
export root work jobs known_ids apply_mutant runtime

ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(grep -v -e '^#' -e '^id' -e '^\s*$' dv/mutants/mutants.tsv | cut -f1)
fi
# the eqy rows start first, because each takes longer than a unit testbench build
eqy_ids=()
sim_ids=()
for id in "${ids[@]}"; do
  grep -qP "^$id\t" dv/mutants/mutants.tsv || { echo "no mutant $id in the table"; exit 1; }
  rm -f "$work/$id.verdict"
  if grep -qP "^$id\t[^\t]*(\t[^\t]*){4}\teqy " dv/mutants/mutants.tsv; then
    eqy_ids+=("$id")
  else
    sim_ids+=("$id")
  fi
done
# The tests that the rows name first run on an unchanged copy, because a kill means nothing if the test fails
# without its mutant. These builds also fill the compiler cache, from which a row recompiles only the files
# that its mutant changes. The cache keys hold paths relative to the copy, so every copy shares them.
reference_ok=1
if [[ ${#sim_ids[@]} -gt 0 ]]; then
  if command -v ccache >/dev/null; then
    export OBJCACHE=ccache CCACHE_DIR=$(cd "$work" && pwd)/ccache CCACHE_BASEDIR=$(cd "$work" && pwd)
    export CCACHE_SLOPPINESS=pch_defines,time_macros
  fi
  # A row runs at nice 19 in CI, where a mutant that the cycle watchdog stops may get little of a core for
  # most of its 600 s, so the models keep -Os, which runs them faster.
  export UNIT_OPT=-Os
  BUILD=$work/runtime JOBS=$jobs bash dv/scripts/run_tests.sh --runtime >"$work/runtime.log" 2>&1 ||
    echo "run-time library not built, see $work/runtime.log; every row builds its own"
  reference=$work/reference
  rm -rf "$reference"
  mkdir -p "$reference"
  cp -r rtl dv include "$reference"/
  for id in "${sim_ids[@]}"; do
    grep -P "^$id\t" dv/mutants/mutants.tsv | cut -f7
  done | grep -v '^waived:' | sort -u | awk '{ print $1, $2, $3, "ci" }' >"$reference/dv/tests.txt"
  if [[ -s $reference/dv/tests.txt ]] &&
    ! (cd "$reference" && JOBS=$jobs BUILD=build RUNTIME=$runtime bash dv/scripts/run_tests.sh ci >run.log 2>&1); then
    reference_ok=0
    echo "the named tests do not all pass without a mutant, see $reference/run.log"
  fi
fi
printf '%s\n' "${eqy_ids[@]}" "${sim_ids[@]}" | xargs -P "$jobs" -I '{}' bash -c 'mutant_one "$1"' mutant_one '{}'

declare -A count=([killed]=0 [equivalent]=0 [survived]=0 [known]=0 [broken]=0 [waived]=0)
for id in "${ids[@]}"; do
  if [[ -f $work/$id.verdict ]]; then
    read -r kind message <"$work/$id.verdict"
  else
    kind=broken
    message="$id gave no verdict"
  fi
  count[$kind]=$((count[$kind] + 1))
  echo "$message"
done

echo "mutants: ${count[killed]} killed, ${count[equivalent]} proved equivalent, ${count[survived]} survived," \
  "${count[known]} known survivors, ${count[broken]} not built or timed out, ${count[waived]} waived"
[[ ${count[waived]} -le 2 ]] || echo "more than two mutants waived"
[[ $reference_ok == 1 && ${count[survived]} -eq 0 && ${count[broken]} -eq 0 && ${count[waived]} -le 2 ]]
