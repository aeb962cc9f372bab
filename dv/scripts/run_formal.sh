#!/bin/bash
# Runs every SymbiYosys task under dv/formal, up to four at a time. A task
# passes only when sby reports PASS; an error, a failure, an undecided proof
# or the time limit fails the run.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)
jobs=${2:-4}
limit=${FORMAL_LIMIT:-240}
export TMPDIR=/tmp

if ! command -v sby >/dev/null; then
  echo "missing tool: sby"
  exit 1
fi

cd "$root"
run_one() {
  local sby=$1
  local name
  name=$(basename "$sby" .sby)
  local start=$SECONDS
  timeout "$limit" sby -f -d "$build/$name" "$sby" >"$build/$name.log" 2>&1
  local status=$?
  local result=FAIL
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$build/$name.log"; then
    result=PASS
  elif [ "$status" -eq 124 ]; then
    result=TIMEOUT
  fi
  echo "$name: $result in $((SECONDS - start)) s"
  [ "$result" = PASS ]
}
export -f run_one
export build limit

ls dv/formal/*.sby | xargs -P "$jobs" -I{} bash -c 'run_one {}' >"$build/summary.txt"
status=$?
sort "$build/summary.txt"
total=$(ls dv/formal/*.sby | wc -l)
passed=$(grep -c ': PASS' "$build/summary.txt")
echo "$passed of $total proofs passed"
[ "$status" -eq 0 ] && [ "$passed" -eq "$total" ]
