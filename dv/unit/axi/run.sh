#!/bin/sh
# usage: run.sh [test ...]   (SEEDS="1 2 3" to change the seeds)
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD:-$root/build/axi/unit}
seeds=${SEEDS:-"1 2 3"}
tests=${*:-"random poison reset records perf4 perf8"}

cd "$root"
verilator --binary --timing --assert -j 2 ${COVERAGE:+--coverage-line --coverage-user} -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  -Irtl/include -Mdir "$build" --top-module bmx_axi_tb -o bmx_axi_tb \
  rtl/bmx_fifo.v rtl/bmx_ram_1r1w.v \
  rtl/bmx_axi_rd_issue.v rtl/bmx_axi_rd_data.v rtl/bmx_axi_wr.v rtl/bmx_axi.v \
  dv/checkers/bmx_axi_checker.sv \
  dv/unit/axi/bmx_axi_unit_if.sv dv/unit/axi/bmx_axi_tb_pkg.sv dv/unit/axi/bmx_axi_tb.sv \
  > "$build.log" 2>&1 || { cat "$build.log"; exit 1; }

status=0
for test in $tests; do
  for seed in $seeds; do
    out=$("$build/bmx_axi_tb" +test="$test" +seed="$seed" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$build/coverage.$test.$seed.dat" 2>&1) || true
    echo "$out" | grep -v '^- ' || true
    echo "$out" | grep -q "^PASS $test seed $seed" || status=1
  done
done
exit $status
