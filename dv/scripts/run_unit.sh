#!/bin/bash
# Runs every unit testbench (dv/unit/*/run.sh) at once and counts its PASS and
# FAIL lines. A unit whose build fails counts as one failure.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/unit}" && cd "${1:-$root/build/unit}" && pwd)
for runner in "$root"/dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$runner")")
  (
    BUILD="$build/$unit" sh "$runner" >"$build/$unit.log" 2>&1
    echo $? >"$build/$unit.status"
  ) &
done
wait

passed=0
failed=0
for runner in "$root"/dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$runner")")
  log="$build/$unit.log"
  p=$(grep -c '^PASS ' "$log")
  f=$(grep -c '^FAIL ' "$log")
  if [ "$(cat "$build/$unit.status")" -ne 0 ] && [ "$f" -eq 0 ]; then
    f=1
  fi
  echo "$unit: $p passed, $f failed"
  grep '^FAIL ' "$log" | sed 's/^/    /'
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
