#!/bin/bash
# Runs every unit testbench (dv/unit/*/run.sh) and counts its PASS and FAIL
# lines. A unit whose build fails counts as one failure.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/unit}" && cd "${1:-$root/build/unit}" && pwd)
passed=0
failed=0
for runner in "$root"/dv/unit/*/run.sh; do
  unit=$(basename "$(dirname "$runner")")
  log="$build/$unit.log"
  BUILD="$build/$unit" sh "$runner" >"$log" 2>&1
  status=$?
  p=$(grep -c '^PASS ' "$log")
  f=$(grep -c '^FAIL ' "$log")
  if [ "$status" -ne 0 ] && [ "$f" -eq 0 ]; then
    f=1
  fi
  echo "$unit: $p passed, $f failed"
  grep '^FAIL ' "$log" | sed 's/^/    /'
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
