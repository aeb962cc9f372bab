#!/usr/bin/env bash
# usage: run_tests.sh [build dir] [case list] [build jobs]   (PARALLEL=N runs N tests at once)
# BENCH=att runs the attention engine's testbench, BENCH=att-model its model
# alone without the engine
set -u

root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${1:-$root/build/tests}" && cd "${1:-$root/build/tests}" && pwd)
cases=${2:-$root/dv/tests/cases/regress.list}
jobs=${3:-2}

bench=${BENCH:-matrix}
case $bench in
  att | att-model)
    list=bmx_att.f tb="$root/dv/att" pkg=bmx_att_tb_pkg.sv top=tb_att_top check=check_att_float64.py
    ;;
  *)
    list=bmx.f tb="$root/dv/tb" pkg=bmx_tb_pkg.sv top=tb_top check=check_float64.py
    ;;
esac
common="$root/dv/tb"

# design files: an explicit list, the shipped .f list, or every unit
if [ "$bench" = att-model ]; then
  rtl=
elif [ -n "${RTL_FILES:-}" ]; then
  rtl=$RTL_FILES
elif [ -f "$root/rtl/$list" ]; then
  rtl=$(sed -e 's/#.*//' -e "s|^rtl/|$root/rtl/|" "$root/rtl/$list" | grep -v -e '^ *$' -e '^+incdir' -e '^-I')
else
  rtl=$(ls "$root"/rtl/*.v)
fi
# CHECKER_FILES replaces the bound checkers, for a build with a netlist in
# place of a unit
checkers=${CHECKER_FILES-$(ls "$root"/dv/checkers/*.sv 2>/dev/null || true)}
# the attention bench takes only the checkers whose bound module it builds
if [ "$bench" != matrix ]; then
  kept=
  for checker in $checkers; do
    target=$(sed -n 's/^bind \([A-Za-z0-9_]*\) .*/\1/p' "$checker" | head -n 1)
    if echo "$rtl" | grep -q "/$target\.v\$"; then
      kept="$kept $checker"
    fi
  done
  checkers=$kept
fi
model_only=
[ "$bench" = att-model ] && model_only=-DATT_MODEL_ONLY

# COVERAGE=1 builds with line, branch and cover point counters, and every
# test leaves its counts in its own folder
coverage=${COVERAGE:+--coverage-line --coverage-user}

# -O1 rather than the default -Os, which takes far longer on the coverage build;
# OPT_FLAGS overrides it
opt=${OPT_FLAGS:-OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1}

# REUSE=1 runs an existing build, MISSING=1 skips the tests that passed with it
# already; KNOWN=1 runs the known-issues list, whose failures are reported but
# do not fail the run; VFLAGS adds Verilator options
if [ -n "${REUSE:-}" ] && [ -x "$build/obj/V$top" ]; then
  :
elif ! verilator --binary --timing --assert -j "$jobs" --top-module $top $coverage -MAKEFLAGS "$opt" \
  --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style ${VFLAGS:-} $model_only \
  -I"$root/rtl/include" -I"$tb" -I"$common" -Mdir "$build/obj" -o V$top \
  "$tb/$pkg" "$common/bmx_axi_if.sv" "$common/bmx_axil_if.sv" $rtl $checkers "$tb/$top.sv" \
  >"$build/build.log" 2>&1; then
  tail -n 30 "$build/build.log"
  echo "build failed"
  echo "0 passed, 1 failed"
  exit 1
else
  # results of an earlier build are stale
  rm -rf "$build"/*.[0-9]*
fi

# one test, with its result as one block of output and a passed file; words
# after the seed are plusargs, with paths under dv/ taken from the repository
# root
run_one() {
  local name=$1 seed=$2 run="$build/$1.$2" start status=FAIL report plusargs code
  shift 2
  plusargs=$(echo "$*" | sed "s|=dv/|=$root/dv/|g")
  if [ -n "${MISSING:-}" ] && [ -f "$run/passed" ] && [ -f "$run/coverage.dat" ]; then
    echo "PASS $name $seed (earlier run)"
    return
  fi
  rm -rf "$run"
  mkdir -p "$run/dump"
  start=$(date +%s)
  timeout "${TEST_TIMEOUT:-3600}" "$build/obj/V$top" +TEST="$name" +SEED="$seed" \
    +DUMP="$run/dump" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +verilator+coverage+file+"$run/coverage.dat" +CASES="$root/dv/tests/cases" $plusargs \
    >"$run/log" 2>&1
  code=$?
  if [ "$code" -eq 0 ] && grep -q '^TEST PASSED' "$run/log" &&
    python3 "$root/dv/scripts/$check" "$run/dump" >>"$run/log" 2>&1; then
    status=PASS
    touch "$run/passed"
  fi
  report="$status $name $seed ($(($(date +%s) - start)) s) $(grep -h -e '^LATENCY' -e '^UTILIZATION' "$run/log" | tr '\n' ' ')"
  # a wall-clock time-out is not a test result, so it is named apart
  if [ "$code" -eq 124 ]; then
    report+="time-out after ${TEST_TIMEOUT:-3600} s"
  fi
  if [ "$status" = FAIL ] && grep -q -e 'ERROR' -e 'TEST FAILED' -e '%Error' -e 'MISMATCH' "$run/log"; then
    report+=$'\n'$(grep -m 5 -e 'ERROR' -e 'TEST FAILED' -e '%Error' -e 'MISMATCH' "$run/log" | sed 's/^/    /')
  fi
  echo "$report"
}

# PARALLEL tests at once
export -f run_one
export root build top check
grep -v -e '^ *#' -e '^ *$' "$cases" >"$build/cases.run"
xargs -r -P "${PARALLEL:-1}" -L 1 bash -c 'run_one "$@"' run_one <"$build/cases.run"

passed=0
failed=0
while read -r name seed _; do
  if [ -f "$build/$name.$seed/passed" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done <"$build/cases.run"

if [ -n "${KNOWN:-}" ]; then
  echo "known issues: $failed still failing, $passed now passing"
  exit 0
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
