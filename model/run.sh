#!/usr/bin/env bash
set -euo pipefail

out=${1:-build/model}
models=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

failed=0
for name in clm_msg clm_pipe; do
  rumur --quiet --deadlock-detection stuck --pack-state off --output "$out/$name.c" "$models/$name.m"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread

  # a model that runs past five minutes counts as failed
  start=$SECONDS
  if timeout 300 "$out/$name" > "$out/$name.log" 2>&1 && grep -q 'No error found' "$out/$name.log"; then
    states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -n 1)
    echo "$name: no error, $states, $((SECONDS - start)) s"
  else
    echo "$name: FAILED, see $out/$name.log"
    failed=1
  fi
done
exit $failed
