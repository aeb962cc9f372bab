#!/bin/bash
# Runs every SymbiYosys task under dv/formal, up to four at a time. A task
# passes only when sby reports PASS; an error, a failure, an undecided proof
# or the time limit fails the run.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/formal}" && cd "${1:-$root/build/formal}" && pwd)
jobs=${2:-4}
export FORMAL_LIMIT=${FORMAL_LIMIT:-1800}
export TMPDIR=/tmp

if ! command -v sby >/dev/null; then
  echo "missing tool: sby"
  exit 1
fi

# one line per task: the .sby file and its task name, if it has tasks
cd "$root"
tasks=$(for sby in dv/formal/*.sby; do
  names=$(sed -n '/^\[tasks\]/,/^\[/p' "$sby" | sed -e '/^\[/d' -e '/^ *$/d')
  if [ -z "$names" ]; then
    echo "$sby"
  else
    for name in $names; do echo "$sby $name"; done
  fi
done)

run_one() {
  local sby=$1
  local task=${2:-}
  local name
  name=$(basename "$sby" .sby)${task:+_$task}
  local start=$SECONDS
  timeout "$FORMAL_LIMIT" sby -f -d "$build/$name" "$sby" $task >"$build/$name.log" 2>&1
  local status=$?
  local result=FAIL
  if [ "$status" -eq 0 ] && grep -q "DONE (PASS" "$build/$name.log"; then
    result=PASS
  elif [ "$status" -eq 124 ]; then
    result=TIMEOUT
  fi
  echo "$name: $result in $((SECONDS - start)) s"
  grep -h "failed assertion" "$build/$name.log" | sed 's/^.*summary: */    /'
  [ "$result" = PASS ]
}
export -f run_one
export build

echo "$tasks" | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ >"$build/summary.txt"
cat "$build/summary.txt"
total=$(echo "$tasks" | wc -l)
passed=$(grep -c ': PASS' "$build/summary.txt")
echo "$passed of $total proofs passed"

# tasks of the known-issues lists fail without failing the run; every other task must pass
known=$(cat dv/formal/*known.list 2>/dev/null | sed -e 's/#.*//' -e '/^ *$/d' | awk '{print $1}')
names=$(echo "$tasks" | while read -r sby task; do echo "$(basename "$sby" .sby)${task:+_$task}"; done)
status=0
for name in $names; do
  if grep -q "^$name: PASS" "$build/summary.txt"; then
    if echo "$known" | grep -qx "$name"; then
      echo "$name: passes but stands in the known-issues list"
    fi
  elif echo "$known" | grep -qx "$name"; then
    echo "$name: known issue, not counted"
  else
    status=1
  fi
done
exit $status
