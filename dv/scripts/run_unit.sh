#!/bin/bash
# usage: run_unit.sh [build dir] [build jobs]
#        run_unit.sh --unit array|axi|racc|att_softmax|att_pv [test ...]   (SEEDS="1 2 3" to change the seeds)
# The first form runs every unit testbench at once and counts its PASS and
# FAIL lines, a unit whose build fails counting as one failure. The second
# runs one unit into BUILD.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
units="array axi racc att_softmax att_pv"
jobs=2

# every bench starts from random initial state, drawn again from the seed of
# each run
build_bench() {
  local dir=$1 top=$2
  shift 2
  mkdir -p "$dir"
  verilator --binary --timing --assert -j "$jobs" ${COVERAGE:+--coverage-line --coverage-user} \
    -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
    -Irtl/include -Mdir "$dir" --top-module "$top" -o "$top" "$@" \
    >"$dir/build.log" 2>&1 || { cat "$dir/build.log"; return 1; }
}

# a bench given a test name gets it with the seed as plusargs, and must name
# both in its PASS line
run_seeds() {
  local binary=$1 coverage=$2 test=${3:-} seed out
  for seed in $seeds; do
    out=$("$binary" ${test:+"+test=$test" "+seed=$seed"} \
      +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$coverage.$seed.dat" 2>&1) || true
    echo "$out" | grep -v '^- ' || true
    echo "$out" | grep -q "^PASS${test:+ $test seed $seed}" || status=1
  done
}

# tests: cell, or an array size ROWSxCOLS; 32x32 takes about five minutes to build
unit_array() {
  local model=dv/unit/array/bmx_array_model_pkg.sv test
  local rtl="rtl/bmx_array.v rtl/bmx_array_collect.v rtl/bmx_mac_cell.v rtl/bmx_array_decode.v"
  seeds=${SEEDS:-"1 2"}
  for test in ${*:-cell 4x4 8x8 5x20 4x32}; do
    if [ "$test" = cell ]; then
      build_bench "$build/$test" tb_bmx_mac_cell $model dv/unit/array/tb_bmx_mac_cell.sv \
        rtl/bmx_mac_cell.v rtl/bmx_array_decode.v || return 1
      run_seeds "$build/$test/tb_bmx_mac_cell" "$build/$test/coverage"
    else
      build_bench "$build/$test" tb_bmx_array -GROWS="${test%x*}" -GCOLS="${test#*x}" $model \
        dv/unit/array/tb_bmx_array.sv dv/checkers/bmx_array_checker.sv $rtl || return 1
      run_seeds "$build/$test/tb_bmx_array" "$build/$test/coverage"
    fi
  done
}

unit_axi() {
  local test
  seeds=${SEEDS:-"1 2 3"}
  build_bench "$build" bmx_axi_tb \
    rtl/bmx_fifo.v rtl/bmx_ram_1r1w.v \
    rtl/bmx_axi_rd_issue.v rtl/bmx_axi_rd_data.v rtl/bmx_axi_wr.v rtl/bmx_axi.v \
    dv/checkers/bmx_axi_checker.sv \
    dv/unit/axi/bmx_axi_unit_if.sv dv/unit/axi/bmx_axi_tb_pkg.sv dv/unit/axi/bmx_axi_tb.sv || return 1
  for test in ${*:-random poison reset records perf4 perf8}; do
    run_seeds "$build/bmx_axi_tb" "$build/coverage.$test" "$test"
  done
}

unit_racc() {
  local test
  seeds=${SEEDS:-"1 2"}
  build_bench "$build" tb_racc --unroll-count 8 -CFLAGS -O1 \
    rtl/bmx_fifo.v rtl/bmx_ram_sp.v \
    rtl/bmx_racc_lzc.v rtl/bmx_racc_convert.v rtl/bmx_fp32_round.v rtl/bmx_racc_fp_add.v \
    rtl/bmx_row_acc.v rtl/bmx_racc_drain.v rtl/bmx_racc.v \
    dv/checkers/bmx_racc_checker.sv \
    dv/unit/racc/racc_model_pkg.sv dv/unit/racc/tb_racc.sv || return 1
  for test in ${*:-basic random edges stall poison reset}; do
    run_seeds "$build/tb_racc" "$build/coverage.$test" "$test"
  done
}

# the attention units take the attention bench's model from dv/att and their
# submodules from rtl/ by name. Their coverage files are named att_coverage so
# that make coverage, which reports the matrix engine, does not count them.
att_bench() {
  local top=$1 unit=$2
  build_bench "$build" "$top" -CFLAGS -O1 -Idv/tb -Idv/att -y rtl \
    dv/unit/att/att_unit_pkg.sv "dv/unit/att/$top.sv" "rtl/bmx_att_$unit.v" \
    "dv/checkers/bmx_att_${unit}_checker.sv"
}

unit_att_softmax() {
  local test
  seeds=${SEEDS:-"1 2"}
  att_bench tb_att_softmax softmax || return 1
  for test in ${*:-exp2 equal rise underflow special mask random}; do
    run_seeds "$build/tb_att_softmax" "$build/att_coverage.$test" "$test"
  done
}

unit_att_pv() {
  local test
  seeds=${SEEDS:-"1 2"}
  att_bench tb_att_pv pv || return 1
  for test in ${*:-formats special first correction ties random}; do
    run_seeds "$build/tb_att_pv" "$build/att_coverage.$test" "$test"
  done
}

# the unit's tests into $build; fails if a build or a run fails
run_unit() {
  local unit=$1
  shift
  status=0
  cd "$root" || return 1
  case $unit in
    array) unit_array "$@" || status=1 ;;
    axi) unit_axi "$@" || status=1 ;;
    racc) unit_racc "$@" || status=1 ;;
    att_softmax) unit_att_softmax "$@" || status=1 ;;
    att_pv) unit_att_pv "$@" || status=1 ;;
    *)
      echo "unknown unit $unit, expected one of: $units"
      return 1
      ;;
  esac
  return $status
}

if [ "${1:-}" = --unit ]; then
  unit=${2:?usage: run_unit.sh --unit <unit> [test ...]}
  shift 2
  build=${BUILD:-$root/build/$unit/unit}
  run_unit "$unit" "$@"
  exit $?
fi

build_root=$(mkdir -p "${1:-$root/build/unit}" && cd "${1:-$root/build/unit}" && pwd)
jobs=${2:-$jobs}
for unit in $units; do
  (
    build="$build_root/$unit"
    run_unit "$unit" >"$build_root/$unit.log" 2>&1
    echo $? >"$build_root/$unit.status"
  ) &
done
wait

passed=0
failed=0
for unit in $units; do
  log="$build_root/$unit.log"
  p=$(grep -c '^PASS ' "$log")
  f=$(grep -c '^FAIL ' "$log")
  if [ "$(cat "$build_root/$unit.status")" -ne 0 ] && [ "$f" -eq 0 ]; then
    f=1
  fi
  echo "$unit: $p passed, $f failed"
  grep '^FAIL ' "$log" | sed 's/^/    /'
  passed=$((passed + p))
  failed=$((failed + f))
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
