#!/usr/bin/env bash
set -euo pipefail

usage="usage: scripts/run_tests.sh [-C tree] [-o out] [-j jobs] [-c] [key ...]"
self=$(readlink -f "$0")
root=.
out=build/test
jobs=$(nproc)
coverage=0
while getopts C:o:j:c opt; do
  case $opt in
    C) root=$OPTARG ;;
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    c) coverage=1 ;;
    *) echo "$usage" >&2; exit 2 ;;
  esac
done
shift $((OPTIND - 1))
root=$(cd "$root" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
copts=()
vflags=(--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal)

# -O1 builds the large top in about 60% of the time of the default -Os and simulates as fast
vflags+=(-MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1")

# coverage counts the design only, so the testbench runs uninstrumented at full speed
if [[ $coverage -eq 1 ]]; then
  copts=(-c)
  [[ -f $out/coverage.vlt ]] ||
    printf '`verilator_config\ncoverage_off -file "dv/*"\ncoverage_off -file "formal/*"\n' \
      > "$out/coverage.vlt"
  vflags+=(--coverage-line "$out/coverage.vlt")
fi

# one unit testbench or one top-level build, its status in build.status
build_one() {
  local kind=${1%%:*} name=${1#*:} dir top params=() bjobs=2 rc=0 status var=PARAMS_${1#*:}
  dir=$out/$kind/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  if [[ $kind == unit ]]; then
    set -- "${name}_tb" "dv/unit/${name}_tb.sv" "dv/unit/${name}_tb.f"
  elif [[ -n ${!var+set} ]]; then
    read -ra params <<< "${!var}"
    bjobs=$jobs
    set -- clm_tb_top dv/tb/clm_tb_top.sv dv/tb/clm_tb.f
  else
    echo "top $name: $var is not set (run through make)" | tee "$dir/build.log" >&2
    echo FAIL > "$dir/build.status"
    return 0
  fi
  top=$1
  for file in "$2" "$3"; do
    if [[ ! -f $root/$file ]]; then
      echo "$kind $name: missing $file" | tee "$dir/build.log" >&2
      echo MISSING > "$dir/build.status"
      return 0
    fi
  done

  # verilator drops its own -j under a make jobserver, so the build leaves the schedule's one
  (cd "$root" && timeout -k 10 "${BUILD_TIMEOUT:-3600}" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    verilator "${vflags[@]}" --build-jobs "$bjobs" --verilate-jobs "$bjobs" --top-module "$top" \
    -f "$3" "${params[@]}" --Mdir "$dir" -o sim) > "$dir/build.log" 2>&1 || rc=$?
  if [[ $rc -eq 0 && -x $dir/sim ]]; then
    echo OK > "$dir/build.status"
    return 0
  fi
  status=FAIL
  [[ $rc -ne 124 && $rc -ne 137 ]] || status=TIMEOUT
  echo $status > "$dir/build.status"
  echo "$kind $name: build failed ($status), log $dir/build.log" >&2
  tail -n 20 "$dir/build.log" >&2
}

# one list row, its result line in results/<key>
run_one() {
  local key=$1 kind name build seed timeout expect reason dir label args log status rc=0
  local start=$SECONDS
  IFS=$'\t' read -r kind name build seed timeout expect reason < "$out/rows/$key"
  if [[ $kind == unit ]]; then
    dir=$out/unit/$name
    label=${name}_tb
    args=()
  else
    dir=$out/top/$build
    label=$name
    args=("+test=$name" "+seed=$seed")
  fi
  args+=(+verilator+rand+reset+2 "+verilator+seed+$seed")
  [[ $coverage -eq 0 ]] || args+=("+verilator+coverage+file+$out/coverage/$key.dat")
  log=$out/logs/$key.log
  status=$(cat "$dir/build.status" 2> /dev/null || echo FAIL)
  if [[ $status == OK ]]; then
    (cd "$root" && timeout -k 10 "$timeout" "$dir/sim" "${args[@]}") > "$log" 2>&1 || rc=$?
    if [[ $rc -eq 124 || $rc -eq 137 ]]; then
      status=TIMEOUT
    elif [[ $rc -eq 0 && $(grep -cxF "PASS $label" "$log") -eq 1 ]] &&
      ! grep -q '%Error' "$log"; then
      status=PASS
    else
      status=FAIL
    fi
  else
    [[ $status == MISSING ]] || status=BUILD-$status
    cp "$dir/build.log" "$log" 2> /dev/null || true
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$key" "$kind" "$name" "$build" "$seed" \
    "$expect" "$status" $((SECONDS - start)) "$reason" > "$out/results/$key"
}

case ${1:-} in
  _build) build_one "$2"; exit 0 ;;
  _run) run_one "$2"; exit 0 ;;
esac

# one row file per key of both lists
rm -rf "$out/rows" "$out/results" "$out/logs" "$out/coverage"
mkdir -p "$out/rows" "$out/results" "$out/logs"
[[ $coverage -eq 0 ]] || mkdir -p "$out/coverage"
keys=()
bad=0
for kind in unit top; do
  file=dv/tests/cases/${kind}_tests.txt
  if [[ ! -f $root/$file ]]; then
    echo "missing test list $file" >&2
    bad=1
    continue
  fi
  number=0
  while IFS= read -r line || [[ -n $line ]]; do
    number=$((number + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    build=-
    if [[ $kind == unit ]]; then
      read -r name seed timeout expect reason <<< "$line"
      key=unit:$name:$seed
    else
      read -r name build seed timeout expect reason <<< "$line"
      key=top:$name:$build:$seed
    fi
    if [[ ! $name =~ ^[A-Za-z0-9_]+$ || ! $seed =~ ^[0-9]+$ || ! $timeout =~ ^[0-9]+$ ]] ||
      [[ ! $expect =~ ^(pass|known)$ ]] || [[ $expect == known && -z $reason ]] ||
      [[ $expect == pass && -n $reason ]] ||
      [[ $kind == top && ! $build =~ ^(large|small)$ ]]; then
      echo "$file:$number: cannot parse: $line" >&2
      bad=1
    elif [[ -f $out/rows/$key ]]; then
      echo "$file:$number: duplicate row $key" >&2
      bad=1
    else
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$kind" "$name" "$build" "$seed" "$timeout" \
        "$expect" "${reason:--}" > "$out/rows/$key"
      keys+=("$key")
    fi
  done < "$root/$file"
done
[[ $bad -eq 0 ]] || exit 1

if [[ $# -gt 0 ]]; then
  for key in "$@"; do
    [[ -f $out/rows/$key ]] || { echo "no list row for $key" >&2; exit 1; }
  done
  keys=("$@")
fi
[[ ${#keys[@]} -gt 0 ]] || { echo "no tests listed in dv/tests/cases" >&2; exit 1; }

# A make schedule builds each testbench once and runs its rows, longest time-outs first. Make
# starts every build before it runs a row of a finished one, so a unit testbench builds and runs
# its rows in one job.
mapfile -t order < <(for key in "${keys[@]}"; do
  IFS=$'\t' read -r _ _ _ _ timeout _ < "$out/rows/$key"
  printf '%s\t%s\n' "$timeout" "$key"
done | sort -t$'\t' -k1,1nr -s | cut -f2)
runner="bash $self -C $root -o $out -j $jobs ${copts[*]}"
declare -A unit_runs=() top_builds=()
goals=()
rules=()
for i in "${!order[@]}"; do
  IFS=: read -r kind name build _ <<< "${order[$i]}"
  if [[ $kind == unit ]]; then
    [[ -n ${unit_runs[$name]:-} ]] || goals+=("unit-$name")
    unit_runs[$name]+="\t@$runner _run ${order[$i]}\n"
  else
    goals+=("run$i")
    rules+=("run$i: top-$build\n\t@$runner _run ${order[$i]}\n")
    top_builds[$build]=1
  fi
done
for build in "${!top_builds[@]}"; do
  rules+=("top-$build:\n\t@$runner _build top:$build\n")
done
for name in "${!unit_runs[@]}"; do
  rules+=("unit-$name:\n\t@$runner _build unit:$name\n${unit_runs[$name]}")
done
printf 'all: %s\n' "${goals[*]}" > "$out/schedule.mk"
printf '%b' "${rules[@]}" >> "$out/schedule.mk"
make -s -k -j "$jobs" -f "$out/schedule.mk" all || true

# summary
passed=0
failed=0
known_failed=0
known_passed=0
: > "$out/results.tsv"
printf '\n%-8s %-28s %-6s %6s %-6s %-14s %6s  %s\n' kind test build seed expect result time note
for key in "${keys[@]}"; do
  [[ -f $out/results/$key ]] ||
    printf '%s\t-\t-\t-\t-\t-\tFAIL\t0\trunner produced no result\n' "$key" > "$out/results/$key"
  IFS=$'\t' read -r _ kind name build seed expect status secs reason < "$out/results/$key"
  cat "$out/results/$key" >> "$out/results.tsv"
  note="log $out/logs/$key.log"
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
    note=
    [[ $expect == known ]] && known_passed=$((known_passed + 1)) && note="known issue now passes"
  elif [[ $expect == known ]]; then
    known_failed=$((known_failed + 1))
    note="known issue: $reason"
  else
    failed=$((failed + 1))
  fi
  printf '%-8s %-28s %-6s %6s %-6s %-14s %5ss  %s\n' "$kind" "$name" "$build" "$seed" "$expect" \
    "$status" "$secs" "$note"
done
echo
echo "known issues: $known_failed failed, $known_passed now passing"
echo "test: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
