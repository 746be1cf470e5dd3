#!/usr/bin/env bash
# Builds and runs the runs of dv/tests.txt in the set named by $1 (ci, full or unit), or every run of
# the tests named by the arguments.
# A run starts from random initial state, or from all zeros or all ones when the optional fifth field of its
# line says zeros or ones, and such a run is named with that word after its seed.
# A run passes when it exits 0, prints a line starting with PASS and reports no %Error. Runs in the known set
# (run with ci) and the known-full set (run with full) are run and reported but do not fail the suite.
# A run is stopped after 600 s of wall time, or after two hours in the full and known-full sets, whose long
# runs measure the targets.
# COVERAGE=1 builds with line and user coverage in a separate folder and has every run write its coverage
# data there, listed in runs.txt for dv/coverage/report.py.
# The benches are built side by side and each run starts as soon as its bench is built, the longest first by
# the seconds of dv/run_times.txt. One make shares JOBS slots between the Verilator passes, the C++ compiles
# of every bench and the runs, so that no more than JOBS processes run at once.
# The Verilator run-time library is compiled once into <build>/runtime and copied into every bench, or taken
# from $RUNTIME when that folder holds one built with the same options. --runtime builds only the library.
set -u
selection=${*:-ci}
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

reset_value() {
  case "$1" in
    zeros) echo 0 ;;
    ones) echo 1 ;;
    *) echo 2 ;;
  esac
}

# the name of a run in the output and the suffix of its files, both naming an initial state other than random
run_label() {
  if [[ $4 == random ]]; then echo "$1 $2 $3"; else echo "$1 $2 $3 $4"; fi
}

run_suffix() {
  [[ $1 == random ]] || echo ".$1"
}

wanted() {
  case "$selection" in
    ci) [[ $1 == ci || $1 == known ]] ;;
    full) true ;;
    unit) [[ $2 == unit/* ]] ;;
    *) [[ " $selection " == *" $3 "* ]] ;;
  esac
}

# larger benches start first, because the 21-hub build is the longest step
build_rank() {
  case "$1" in
    hub21) echo 0 ;;
    hub5) echo 1 ;;
    hub*) echo 2 ;;
    *) echo 3 ;;
  esac
}

declare -A bench_rule
runs=()
while read -r topology test seed set init; do
  [[ -z ${topology:-} || $topology == \#* ]] && continue
  init=${init:-random}
  if [[ $init != random && $init != zeros && $init != ones ]]; then
    echo "dv/tests.txt: $topology $test $seed: unknown initial state $init"
    exit 1
  fi
  wanted "$set" "$topology" "$test" || continue
  bench=${topology%@*}
  variant=default
  [[ $topology == *@* ]] && variant=${topology#*@}
  name=${bench//\//_}_$variant
  if [[ -z ${bench_rule[$name]:-} ]]; then
    if [[ $bench == unit/* ]]; then
      unit=${bench#unit/}
      sources="-f dv/unit/$unit/tb.f $coverage_sources"
      top=tb_$unit
    else
      sources="-f rtl/ddb_hub.f -f dv/formal/sva.f -f dv/tb/$bench.f $coverage_sources"
      top=tb_$bench
    fi
    bench_rule[$name]="$(build_rank "$bench") $name $top $(defines_for "$variant") $sources"
  fi
  runs+=("$topology $test $seed $set $name $init")
done <dv/tests.txt

if [[ ${#runs[@]} -eq 0 && $selection != --runtime ]]; then
  echo "no run selected by $selection"
  exit 1
fi

# expected seconds of each run, unlisted runs first
declare -A expected
while read -r topology test seed seconds more; do
  [[ -z ${topology:-} || $topology == \#* ]] && continue
  if [[ -n ${more:-} ]]; then
    expected["$topology $test $seed $seconds"]=$more
  else
    expected["$topology $test $seed"]=$seconds
  fi
done < <(cat dv/run_times.txt 2>/dev/null)
mapfile -t order < <(for index in "${!runs[@]}"; do
  read -r topology test seed _ _ init <<<"${runs[$index]}"
  printf '%s %s\n' "${expected["$(run_label "$topology" "$test" "$seed" "$init")"]:-1000000}" "$index"
done | sort -k1,1nr -k2,2n | cut -d' ' -f2)

# The test tasks of a bench top compile to functions of several megabytes, which gcc takes many minutes to
# optimize, and they do little work per cycle. They are compiled at -O0, whatever OPT_FAST the make command
# sets, and without the precompiled header of the optimized files.
cat >"$build/bench_top.mk" <<'MAKE'
$(VM_PREFIX)_$(patsubst V%,%,$(VM_PREFIX))__%.o: private override OPT_FAST := -O0
$(VM_PREFIX)_$(patsubst V%,%,$(VM_PREFIX))__%.o: private VK_PCH_I_FAST :=
MAKE
bench_top=$(cd "$build" && pwd)/bench_top.mk
verilate="verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-assign unique"
verilate+=" --x-initial unique +incdir+rtl +incdir+dv/tb -CFLAGS \"-I$PWD/include\" $coverage_flags"

# The library objects depend only on these options, which every bench of one invocation shares, so one
# model without logic builds them. A bench copies them after its own Verilator pass, so that they are newer
# than its makefile. The tree's include folder is left out of the comparison with $RUNTIME, because the
# library includes none of its headers.
runtime=$build/runtime
mkdir -p "$runtime"
printf '%s\n' "${verilate//$PWD/.}" >"$runtime/options.new"
if [[ -n ${RUNTIME:-} ]] && cmp -s "$runtime/options.new" "$RUNTIME/options" &&
  [[ $(cat "$RUNTIME/runtime.built" 2>/dev/null) == ok ]]; then
  runtime=$RUNTIME
fi
cat >"$build/runtime/objects.mk" <<'MAKE'
runtime_objects: $(VK_GLOBAL_OBJS)
MAKE

# the call of std::randomize adds the randomization library, which the hub benches use
cat >"$build/runtime/ddb_runtime.sv" <<'SV'
module ddb_runtime;
  int value;
  initial begin
    void'(std::randomize(value));
    #1 $finish;
  end
endmodule
SV

# The runs of the other benches wait for the 21-hub build, which would otherwise get one or two of the slots
# for its C++ compile while the runs hold the rest, and whose longest run is the longest of all. The other
# benches build beside its Verilator pass.
first_bench=""
for rule in "${bench_rule[@]}"; do
  read -r rank name _ <<<"$rule"
  [[ $rank == 0 ]] && first_bench=$name
done

# A unit testbench's runs take seconds, and its build a minute or more, so its model is compiled at -O0
# rather than the -Os of Verilator's default, or at $UNIT_OPT when that is set. The hub benches keep -Os for
# their long runs.
model_opt() {
  [[ $1 == unit_* ]] && echo "OPT_FAST=${UNIT_OPT:--O0}"
}

# one make rule per bench build and per run
rules=$build/runs.mk
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  printf 'all:'
  for name in $(for rule in "${bench_rule[@]}"; do echo "$rule"; done | sort -k1,1n -k2,2 | cut -d' ' -f2); do
    printf ' %s' "$build/$name.built"
  done
  for index in "${order[@]}"; do
    read -r topology test seed set name init <<<"${runs[$index]}"
    printf ' %s' "$build/$name.$test.$seed$(run_suffix "$init").status"
  done
  echo
  echo "$build/runtime/runtime.built:"
  printf '\t@if %s --top-module ddb_runtime -Mdir %s -o Vddb_runtime %s >%s 2>&1' \
    "$verilate" "$build/runtime" "$build/runtime/ddb_runtime.sv" "$build/runtime/build.log"
  printf ' && $(MAKE) -s -C %s -f Vddb_runtime.mk -f objects.mk runtime_objects >>%s 2>&1;' \
    "$build/runtime" "$build/runtime/build.log"
  printf ' then mv %s %s; echo ok >$@; else echo failed >$@; fi\n' "$build/runtime/options.new" "$build/runtime/options"
  for rule in "${bench_rule[@]}"; do
    read -r _ name top flags <<<"$rule"
    log=$build/$name.build.log
    echo "$build/$name.verilated:"
    printf '\t@echo "build %s"; start=$$EPOCHREALTIME; if %s %s --top-module %s -Mdir %s -o V%s >%s 2>&1;' \
      "$name" "$verilate" "$flags" "$top" "$build/$name" "$top" "$log"
    printf ' then echo "ok $$start" >$@; else echo "failed $$start" >$@; fi\n'
    echo "$build/$name.built: $build/$name.verilated $runtime/runtime.built"
    printf '\t@read -r verdict start <%s; if [[ $$verdict == ok ]]; then' "$build/$name.verilated"
    printf ' if [[ $$(<%s) == ok ]]; then cp %s/*.o %s/; fi;' "$runtime/runtime.built" "$runtime" "$build/$name"
    printf ' $(MAKE) -s -C %s -f V%s.mk -f %s OPT_SLOW=-O0 %s >>%s 2>&1; else false; fi;' "$build/$name" "$top" \
      "$bench_top" "$(model_opt "$name")" "$log"
    printf ' status=$$?; echo "$$start $$EPOCHREALTIME" >%s.build.time;' "$build/$name"
    printf ' if [[ $$status == 0 ]]; then echo ok >$@; else echo failed >$@; echo "  build failed, see %s"; fi\n' "$log"
  done
  for run in "${runs[@]}"; do
    read -r topology test seed set name init <<<"$run"
    top=$(echo "${bench_rule[$name]}" | cut -d' ' -f3)
    stem=$build/$name.$test.$seed$(run_suffix "$init")
    coverage_arg=""
    [[ -n $coverage_flags ]] && coverage_arg="+verilator+coverage+file+$build/data/${stem##*/}.dat"
    if [[ -n $first_bench && $name != "$first_bench" ]]; then
      echo "$stem.status: $build/$name.built | $build/$first_bench.built"
    else
      echo "$stem.status: $build/$name.built"
    fi
    limit=600
    [[ $set == full || $set == known-full ]] && limit=7200
    printf '\t@start=$$EPOCHREALTIME; if [[ $$(<$<) == ok ]]; then timeout %s %s +TEST=%s +SEED=%s +verilator+seed+%s' \
      "$limit" "$build/$name/V$top" "$test" "$seed" "$seed"
    printf ' +verilator+rand+reset+%s %s >%s.log 2>&1; status=$$?; echo "$$start $$EPOCHREALTIME" >%s.time;' \
      "$(reset_value "$init")" "$coverage_arg" "$stem" "$stem"
    printf ' echo $$status >$@; else echo unbuilt >$@; fi\n'
  done
} >"$rules"

rm -f "$build"/*.verilated "$build"/*.built "$build"/*.status "$build"/*.time
[[ $runtime == "$build/runtime" ]] && rm -f "$build/runtime/runtime.built" "$build/runtime"/*.o
if [[ $selection == --runtime ]]; then
  make --no-print-directory -j "$jobs" -f "$rules" "$build/runtime/runtime.built"
  [[ $(<"$build/runtime/runtime.built") == ok ]]
  exit
fi
make --no-print-directory -k -j "$jobs" -f "$rules" all

# verdicts in the order of dv/tests.txt
passed=0
failed=0
known_failed=0
failures=()
results=$build/results.txt
: >"$results"
for run in "${runs[@]}"; do
  read -r topology test seed set name init <<<"$run"
  label=$(run_label "$topology" "$test" "$seed" "$init")
  stem=$build/$name.$test.$seed$(run_suffix "$init")
  status=$(cat "$stem.status" 2>/dev/null || echo missing)
  result=fail
  [[ $status == 0 ]] && grep -q "^PASS" "$stem.log" && ! grep -q "^%Error" "$stem.log" && result=pass
  [[ $status == 124 ]] && echo "  $label: wall-clock time-out"
  [[ $status == unbuilt ]] && echo "  $label: bench not built"
  echo "$result $label $set $name $stem.log" >>"$results"
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    echo "pass $label"
  elif [[ $set == known || $set == known-full ]]; then
    known_failed=$((known_failed + 1))
    echo "known-issue fail $label"
  else
    failed=$((failed + 1))
    failures+=("$label")
    echo "FAIL $label (log $stem.log)"
  fi
  [[ -n $coverage_flags ]] && echo "${stem##*/} $set $result" >>"$build/data/runs.txt"
done

# seconds of each run, in the form of dv/run_times.txt
for run in "${runs[@]}"; do
  read -r topology test seed set name init <<<"$run"
  stem=$build/$name.$test.$seed$(run_suffix "$init")
  [[ -f $stem.time ]] || continue
  read -r start end <"$stem.time"
  awk -v run="$(run_label "$topology" "$test" "$seed" "$init")" -v start="$start" -v end="$end" 'BEGIN { printf "%s %.0f\n", run, end - start }'
done >"$build/run_times.txt"

for failure in "${failures[@]}"; do echo "failed: $failure"; done
[[ $known_failed -gt 0 ]] && echo "$known_failed known-issue runs failed (listed in the README)"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
