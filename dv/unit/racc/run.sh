#!/bin/sh
# usage: run.sh [test ...]   (SEEDS="1 2 3" to change the seeds)
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build/racc/unit}
seeds=${SEEDS:-"1 2"}
tests=${*:-"basic random edges stall poison reset"}

cd "$root"
mkdir -p "$build"
verilator --binary --timing --assert -j 2 ${COVERAGE:+--coverage-line --coverage-user} --unroll-count 8 -CFLAGS -O1 -Wno-fatal -Wno-lint -Wno-style \
  -Irtl/include -Mdir "$build" --top-module tb_racc -o tb_racc \
  rtl/bmx_fifo.v rtl/bmx_ram_sp.v \
  rtl/bmx_racc_lzc.v rtl/bmx_racc_convert.v rtl/bmx_racc_fp_add.v \
  rtl/bmx_row_acc.v rtl/bmx_racc_drain.v rtl/bmx_racc.v \
  dv/checkers/bmx_racc_checker.sv \
  dv/unit/racc/racc_model_pkg.sv dv/unit/racc/tb_racc.sv \
  > "$build.log" 2>&1 || { cat "$build.log"; exit 1; }

status=0
for test in $tests; do
  for seed in $seeds; do
    out=$("$build/tb_racc" +test="$test" +seed="$seed" \
      +verilator+coverage+file+"$build/coverage.$test.$seed.dat" 2>&1) || true
    echo "$out" | grep -v '^- ' || true
    echo "$out" | grep -q "^PASS $test seed $seed" || status=1
  done
done
exit $status
