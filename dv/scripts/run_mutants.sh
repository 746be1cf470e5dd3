#!/usr/bin/env bash
# Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs the run named in its test
# column. These are deliberate test bugs, never part of the product. A mutant is killed when its run fails
# (an assertion, a check or the cycle watchdog); a build error or a wall-clock time-out is not a kill.
# Rows whose test column is "eqy <module>" are proved equivalent to the original module with eqy instead,
# and rows whose test column is "waived: <reason>" are reported and not run. A survivor listed on a
# "# known survivor" line of the table is reported as a known issue and does not fail the run.
set -u
root=$PWD
work=${BUILD:-build}/mutants
mkdir -p "$work"
killed=0
survived=0
broken=0
waived=0
equivalent=0
known=0
known_ids=" $(grep -P '^# known survivor\t' dv/mutants/mutants.tsv | cut -f2 | tr '\n' ' ') "

while IFS=$'\t' read -r id file line kind old new test; do
  [[ $id == id || $id == \#* || -z $id ]] && continue
  if [[ $test == waived:* ]]; then
    waived=$((waived + 1))
    echo "$id waived ($file:$line) ${test#waived: }"
    continue
  fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv include "$copy"/
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
text = lines[number - 1]
if text.strip() != old:
    sys.exit(f"line {number} of {path} no longer reads: {old}")
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
PY
  then
    broken=$((broken + 1))
    echo "$id line gone ($file:$line)"
    continue
  fi
  if [[ $test == eqy\ * ]]; then
    module=${test#eqy }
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
    if (cd "$copy" && eqy -f -j "${JOBS:-$(nproc)}" equivalence.eqy >eqy.log 2>&1) && grep -q "DONE (PASS" "$copy/eqy.log"; then
      equivalent=$((equivalent + 1))
      echo "$id proved equivalent by eqy ($file:$line)"
    else
      survived=$((survived + 1))
      echo "$id NOT proved equivalent ($file:$line), see $copy/eqy.log"
    fi
    continue
  fi
  read -r topology name seed <<<"$test"
  printf '%s %s %s ci\n' "$topology" "$name" "$seed" >"$copy/dv/tests.txt"
  if (cd "$copy" && BUILD=build bash dv/scripts/run_tests.sh ci >run.log 2>&1); then
    if [[ $known_ids == *" $id "* ]]; then
      known=$((known + 1))
      echo "$id survived ($file:$line) by $test, a known issue listed in the table and the README"
    else
      survived=$((survived + 1))
      echo "$id SURVIVED ($file:$line) by $test"
    fi
  elif grep -q "build failed" "$copy/run.log"; then
    broken=$((broken + 1))
    echo "$id does not build ($file:$line)"
  elif grep -q "wall-clock time-out" "$copy/run.log"; then
    broken=$((broken + 1))
    echo "$id wall-clock time-out ($file:$line)"
  else
    killed=$((killed + 1))
    echo "$id killed by $test"
  fi
  rm -rf "$copy/build/sim"
done <dv/mutants/mutants.tsv

echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $known known survivors, $broken not built or timed out, $waived waived"
[[ $waived -le 2 ]] || echo "more than two mutants waived"
[[ $survived -eq 0 && $broken -eq 0 && $waived -le 2 ]]
