#!/usr/bin/env bash
# usage: formal/run.sh <build folder> [job.sby ...]
# runs every task of every proof; any result other than a pass fails the run
# with no job named, the jobs in formal/ run and those in formal/deep/ do not
set -euo pipefail

out=${1:?usage: formal/run.sh <build folder> [job.sby ...]}
shift
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"
out=$(cd "$out" && pwd)
export TMPDIR=/tmp
limit=${FORMAL_TIMEOUT:-900}
jobs=${FORMAL_JOBS:-4}

for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: $tool not found" >&2; exit 1; }
done

if [[ $# -gt 0 ]]; then
  files=("$@")
else
  files=()
  for f in "$here"/*.sby; do files+=("$(basename "$f")"); done
fi
[[ ${#files[@]} -gt 0 ]] || { echo "formal: no .sby files" >&2; exit 1; }

# one line per task: job and task name
list=$out/tasks.txt
: > "$list"
for f in "${files[@]}"; do
  [[ -f $here/$f ]] || { echo "formal: missing $f" >&2; exit 1; }
  awk -v job="${f%.sby}" '
    /^\[tasks\]/ { on = 1; next }
    /^\[/ { on = 0 }
    on && NF { print job, $1 }
  ' "$here/$f" >> "$list"
done

# run one task and write its result line
run_task() {
  local job=$1 task=$2 log start rc=0 result kind depth
  log=$out/${job}_${task}.log
  mkdir -p "$(dirname "$log")"
  start=$SECONDS
  # one folder per task, because sby keeps a status database per prefix and tasks of
  # one job that start together can fail to lock it
  (cd "$here" && timeout -k 10 "$limit" sby -f --prefix "$out/$job.$task/$job" "$job.sby" "$task") \
    > "$log" 2>&1 || rc=$?
  if [[ $rc -eq 124 || $rc -eq 137 ]]; then
    result=TIMEOUT
  elif grep -q 'DONE (PASS, rc=0)' "$log"; then
    result=PASS
  elif grep -q 'DONE (FAIL' "$log"; then
    result=FAIL
  elif grep -q 'DONE (UNKNOWN' "$log"; then
    result=UNKNOWN
  else
    result=ERROR
  fi
  depth=$(awk -v task="$task" '
    $1 == "depth" { d = $2 }
    $1 == task ":" && $2 == "depth" { d = $3 }
    END { print d }' "$here/$job.sby")
  if grep -q 'successful proof by k-induction' "$log"; then
    kind="induction, depth $depth"
  else
    kind="bounded, depth $depth"
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$job" "$task" "$result" "$kind" $((SECONDS - start)) > "$out/${job}_${task}.result"
}
export -f run_task
export out here limit

start=$SECONDS
xargs -P "$jobs" -L 1 bash -c 'run_task "$0" "$1"' < "$list" || true

status=0
printf '\n%-16s %-14s %-8s %-22s %6s\n' job task result proof time
while read -r job task; do
  if [[ -f $out/${job}_${task}.result ]]; then
    IFS=$'\t' read -r _ _ result kind secs < "$out/${job}_${task}.result"
  else
    result=ERROR kind=- secs=0
  fi
  printf '%-16s %-14s %-8s %-22s %5ss\n' "$job" "$task" "$result" "$kind" "$secs"
  if [[ $result != PASS ]]; then
    status=1
    echo "  log $out/${job}_${task}.log"
  fi
done < "$list"
echo "formal: $((SECONDS - start)) s wall"
exit $status
