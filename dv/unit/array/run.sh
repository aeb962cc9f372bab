#!/bin/sh
# usage: run.sh [test ...]   (SEEDS="1 2 3" to change the seeds)
# tests: cell, or an array size ROWSxCOLS; 32x32 takes about five minutes to build
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build/array/unit}
seeds=${SEEDS:-"1 2"}
tests=${*:-"cell 4x4 8x8 5x20 4x32"}

cd "$root"
mkdir -p "$build"
rtl="rtl/bmx_array.v rtl/bmx_array_collect.v rtl/bmx_mac_cell.v rtl/bmx_array_decode.v"

status=0
for test in $tests; do
  if [ "$test" = cell ]; then
    top=tb_bmx_mac_cell
    params=""
    files="dv/unit/array/tb_bmx_mac_cell.sv rtl/bmx_mac_cell.v rtl/bmx_array_decode.v"
  else
    top=tb_bmx_array
    params="-GROWS=${test%x*} -GCOLS=${test#*x}"
    files="dv/unit/array/tb_bmx_array.sv dv/checkers/bmx_array_checker.sv $rtl"
  fi
  verilator --binary --timing --assert -j 2 ${COVERAGE:+--coverage-line --coverage-user} -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -Irtl/include -Mdir "$build/$test" --top-module $top -o $top $params \
    dv/unit/array/bmx_array_model_pkg.sv $files \
    > "$build/$test.log" 2>&1 || { cat "$build/$test.log"; exit 1; }
  for seed in $seeds; do
    out=$("$build/$test/$top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build/$test/coverage.$seed.dat" 2>&1) || true
    echo "$out" | grep -v '^- ' || true
    echo "$out" | grep -q "^PASS" || status=1
  done
done
exit $status
