#!/usr/bin/env bash
# usage: scripts/run_tests.sh [-C tree] [-o outdir] [-j jobs] [-c] [key ...]
# a key names one list row: unit:<name>:<seed> or top:<name>:<build>:<seed>
# -c builds with line and branch coverage and writes one coverage file per row under outdir/coverage
set -euo pipefail

self=$(readlink -f "$0")
root=.
out=build/test
jobs=${JOBS:-$(nproc)}
coverage=0
while getopts C:o:j:c opt; do
  case $opt in
    C) root=$OPTARG ;;
    o) out=$OPTARG ;;
    j) jobs=$OPTARG ;;
    c) coverage=1 ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
root=$(cd "$root" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)

unit_list=dv/tests/cases/unit_tests.txt
top_list=dv/tests/cases/top_tests.txt
build_timeout=${BUILD_TIMEOUT:-3600}
vflags=(--binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal)

# -O1 builds the large top in about 60% of the time of the default -Os and simulates as fast
vflags+=(-MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1")
# coverage counts the design only, so the testbench is left uninstrumented and runs at full speed
if [[ $coverage -eq 1 ]]; then
  [[ -f $out/coverage.vlt ]] ||
    printf '`verilator_config\ncoverage_off -file "dv/*"\ncoverage_off -file "formal/*"\n' \
      > "$out/coverage.vlt"
  vflags+=(--coverage-line "$out/coverage.vlt")
fi

# build one unit testbench or one top-level build
build_one() {
  local kind=${1%%:*} name=${1#*:} dir top flist params=() bjobs=2
  dir=$out/$kind/$name
  rm -rf "$dir"
  mkdir -p "$dir"
  if [[ $kind == unit ]]; then
    top=${name}_tb
    flist=dv/unit/${name}_tb.f
    set -- "dv/unit/${name}_tb.sv" "$flist"
  else
    top=clm_tb_top
    flist=dv/tb/clm_tb.f
    local var=PARAMS_$name
    if [[ -z ${!var+set} ]]; then
      echo "build $name: $var is not set" > "$dir/build.log"
      echo FAIL > "$dir/build.status"
      echo "top $name: $var is not set (run through make)" >&2
      return 0
    fi
    read -ra params <<< "${!var}"
    bjobs=$jobs
    set -- dv/tb/clm_tb_top.sv "$flist"
  fi
  for f in "$@"; do
    if [[ ! -f $root/$f ]]; then
      echo "missing $f" > "$dir/build.log"
      echo MISSING > "$dir/build.status"
      echo "$kind $name: missing $f" >&2
      return 0
    fi
  done
  # verilator drops its own -j under a make jobserver, so the build leaves the schedule's one
  local rc=0
  (cd "$root" && timeout -k 10 "$build_timeout" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL verilator "${vflags[@]}" \
    --build-jobs "$bjobs" --verilate-jobs "$bjobs" --top-module "$top" -f "$flist" "${params[@]}" \
    --Mdir "$dir" -o sim) > "$dir/build.log" 2>&1 || rc=$?
  if [[ $rc -eq 0 && -x $dir/sim ]]; then
    echo OK > "$dir/build.status"
  else
    [[ $rc -eq 124 || $rc -eq 137 ]] && echo TIMEOUT > "$dir/build.status" || echo FAIL > "$dir/build.status"
    echo "$kind $name: build failed ($(cat "$dir/build.status")), log $dir/build.log" >&2
    tail -n 20 "$dir/build.log" >&2
  fi
}

# run one list row and write its result line
run_one() {
  local key=$1 kind name build seed timeout expect reason dir label args log status rc=0
  IFS=$'\t' read -r kind name build seed timeout expect reason < "$out/rows/$key"
  if [[ $kind == unit ]]; then
    dir=$out/unit/$name
    label=${name}_tb
    args=(+verilator+rand+reset+2 "+verilator+seed+$seed")
  else
    dir=$out/top/$build
    label=$name
    args=("+test=$name" "+seed=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed")
  fi
  [[ $coverage -eq 0 ]] || args+=("+verilator+coverage+file+$out/coverage/$key.dat")
  log=$out/logs/$key.log
  local start=$SECONDS
  status=$(cat "$dir/build.status" 2>/dev/null || echo FAIL)
  if [[ $status == OK ]]; then
    (cd "$root" && timeout -k 10 "$timeout" "$dir/sim" "${args[@]}") > "$log" 2>&1 || rc=$?
    if [[ $rc -eq 124 || $rc -eq 137 ]]; then
      status=TIMEOUT
    elif [[ $rc -eq 0 && $(grep -cxF "PASS $label" "$log") -eq 1 ]] && ! grep -q '%Error' "$log"; then
      status=PASS
    else
      status=FAIL
    fi
  else
    [[ $status == MISSING ]] || status=BUILD-$status
    cp "$dir/build.log" "$log" 2>/dev/null || true
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$key" "$kind" "$name" "$build" "$seed" \
    "$expect" "$status" $((SECONDS - start)) "$reason" > "$out/results/$key"
}

case ${1:-} in
  _build) build_one "$2"; exit 0 ;;
  _run) run_one "$2"; exit 0 ;;
esac
copts=()
[[ $coverage -eq 0 ]] || copts=(-c)

# read both lists into one row file per key
rm -rf "$out/rows" "$out/results" "$out/logs" "$out/coverage"
mkdir -p "$out/rows" "$out/results" "$out/logs"
[[ $coverage -eq 0 ]] || mkdir -p "$out/coverage"
keys=()
bad=0
parse_list() {
  local kind=$1 file=$2 n=0 line name build seed timeout expect reason key
  if [[ ! -f $root/$file ]]; then
    echo "missing test list $file" >&2
    bad=1
    return
  fi
  while IFS= read -r line || [[ -n $line ]]; do
    n=$((n + 1))
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ $kind == unit ]]; then
      read -r name seed timeout expect reason <<< "$line"
      build=-
    else
      read -r name build seed timeout expect reason <<< "$line"
    fi
    if [[ ! $name =~ ^[A-Za-z0-9_]+$ || ! $seed =~ ^[0-9]+$ || ! $timeout =~ ^[0-9]+$ ]] ||
      [[ $expect != pass && $expect != known ]] ||
      [[ $expect == known && -z $reason ]] || [[ $expect == pass && -n $reason ]] ||
      [[ $kind == top && $build != large && $build != small ]]; then
      echo "$file:$n: cannot parse: $line" >&2
      bad=1
      continue
    fi
    [[ $kind == unit ]] && key=unit:$name:$seed || key=top:$name:$build:$seed
    if [[ -f $out/rows/$key ]]; then
      echo "$file:$n: duplicate row $key" >&2
      bad=1
      continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$kind" "$name" "$build" "$seed" "$timeout" \
      "$expect" "${reason:--}" > "$out/rows/$key"
    keys+=("$key")
  done < "$root/$file"
}
parse_list unit "$unit_list"
parse_list top "$top_list"
[[ $bad -eq 0 ]] || exit 1

if [[ $# -gt 0 ]]; then
  for key in "$@"; do
    [[ -f $out/rows/$key ]] || { echo "no list row for $key" >&2; exit 1; }
  done
  keys=("$@")
fi
if [[ ${#keys[@]} -eq 0 ]]; then
  echo "no tests listed in $unit_list or $top_list" >&2
  exit 1
fi

# build each testbench once and run its rows, longest time-outs first; make starts every build
# before it runs a row of a finished one, so a unit testbench builds and runs in one job
mapfile -t order < <(for key in "${keys[@]}"; do
  IFS=$'\t' read -r _ _ _ _ timeout _ < "$out/rows/$key"
  printf '%s\t%s\n' "$timeout" "$key"
done | sort -t$'\t' -k1,1nr -s | cut -f2)
runner="bash $self -C $root -o $out -j $jobs ${copts[*]}"
declare -A target_of=() recipe_of=() dep_of=()
goals=()
for i in "${!order[@]}"; do
  key=${order[$i]}
  IFS=: read -r kind name rest <<< "$key"
  if [[ $kind == unit ]]; then
    build=unit:$name
    if [[ -z ${target_of[$build]:-} ]]; then
      target_of[$build]=unit$i
      recipe_of[unit$i]="\t@$runner _build $build\n"
      goals+=("unit$i")
    fi
    recipe_of[${target_of[$build]}]+="\t@$runner _run $key\n"
  else
    build=top:${rest%%:*}
    if [[ -z ${target_of[$build]:-} ]]; then
      target_of[$build]=build$i
      recipe_of[build$i]="\t@$runner _build $build\n"
    fi
    recipe_of[run$i]="\t@$runner _run $key\n"
    dep_of[run$i]=${target_of[$build]}
    goals+=("run$i")
  fi
done
{
  printf 'all:%s\n' "$(printf ' %s' "${goals[@]}")"
  for target in "${!recipe_of[@]}"; do
    printf '%s: %s\n%b' "$target" "${dep_of[$target]:-}" "${recipe_of[$target]}"
  done
} > "$out/schedule.mk"
make -s -k -j "$jobs" -f "$out/schedule.mk" all || true

# summary
passed=0
failed=0
known_failed=0
known_passed=0
: > "$out/results.tsv"
printf '\n%-8s %-28s %-6s %6s %-6s %-14s %6s  %s\n' kind test build seed expect result time note
for key in "${keys[@]}"; do
  if [[ ! -f $out/results/$key ]]; then
    printf '%s\t-\t-\t-\t-\t-\tFAIL\t0\trunner produced no result\n' "$key" > "$out/results/$key"
  fi
  IFS=$'\t' read -r _ kind name build seed expect status secs reason < "$out/results/$key"
  cat "$out/results/$key" >> "$out/results.tsv"
  note=
  if [[ $status == PASS ]]; then
    passed=$((passed + 1))
    [[ $expect == known ]] && known_passed=$((known_passed + 1)) && note="known issue now passes"
  elif [[ $expect == known ]]; then
    known_failed=$((known_failed + 1))
    note="known issue: $reason"
  else
    failed=$((failed + 1))
    note="log $out/logs/$key.log"
  fi
  printf '%-8s %-28s %-6s %6s %-6s %-14s %5ss  %s\n' "$kind" "$name" "$build" "$seed" "$expect" \
    "$status" "$secs" "$note"
done
echo
echo "known issues: $known_failed failed, $known_passed now passing"
echo "test: $passed passed, $failed failed"
[[ $failed -eq 0 ]]
