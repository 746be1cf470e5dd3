#!/usr/bin/env bash
# Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs the run named in its test
# column. These are deliberate test bugs, never part of the product. A mutant is killed when its run fails
# (an assertion, a check or the cycle watchdog); a build error or a wall-clock time-out is not a kill.
# Rows whose test column is "eqy <module>" are proved equivalent to the original module with eqy instead,
# and rows whose test column is "waived: <reason>" are reported and not run. A survivor listed on a
# "# known survivor" line of the table is reported as a known issue and does not fail the run.
# Arguments select rows by id (bash dv/scripts/run_mutants.sh M01 M40), and no argument runs every row.
# The eqy rows run first, one at a time on JOBS cores, because one of them has thousands of partitions. The other
# rows then run JOBS at a time, each built with one job and with the Verilator run-time library that is built
# once for all of them.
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
    local module=${test#eqy } copy_path sources
    copy_path=$(realpath "$copy")
    sources=$(grep -v '^\s*$' rtl/ddb_hub.f | tr '\n' ' ')
    {
      echo "[gold]"
      echo "read_slang -D SYNTHESIS -I $root/rtl $(for f in $sources; do printf '%s/%s ' "$root" "$f"; done)--top $module"
      echo "prep -top $module"
      echo "[gate]"
      echo "read_slang -D SYNTHESIS -I $copy_path/rtl $(for f in $sources; do printf '%s/%s ' "$copy_path" "$f"; done)--top $module"
      echo "prep -top $module"
      echo "[strategy sat]"
      echo "use sat"
      echo "depth 5"
    } >"$copy/equivalence.eqy"
    if (cd "$copy" && eqy -f -j "$jobs" equivalence.eqy >eqy.log 2>&1) && grep -q "DONE (PASS" "$copy/eqy.log"; then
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
eqy_ids=()
other_ids=()
for id in "${ids[@]}"; do
  grep -qP "^$id\t" dv/mutants/mutants.tsv || { echo "no mutant $id in the table"; exit 1; }
  rm -f "$work/$id.verdict"
  if grep -qP "^$id\t[^\t]*(\t[^\t]*){4}\teqy " dv/mutants/mutants.tsv; then
    eqy_ids+=("$id")
  else
    other_ids+=("$id")
  fi
done
for id in "${eqy_ids[@]}"; do
  mutant_one "$id"
done
if [[ ${#other_ids[@]} -gt 0 ]]; then
  BUILD=$work/runtime JOBS=$jobs bash dv/scripts/run_tests.sh --runtime >"$work/runtime.log" 2>&1 ||
    echo "run-time library not built, see $work/runtime.log; every row builds its own"
fi
[[ ${#other_ids[@]} -gt 0 ]] && printf '%s\n' "${other_ids[@]}" | xargs -P "$jobs" -I '{}' bash -c 'mutant_one "$1"' mutant_one '{}'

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
[[ ${count[survived]} -eq 0 && ${count[broken]} -eq 0 && ${count[waived]} -le 2 ]]
