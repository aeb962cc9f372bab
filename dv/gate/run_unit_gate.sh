#!/usr/bin/env bash
# the unit testbench under verilator with the unit replaced by its netlist, for
# units laid out at a reduced size that cannot stand in the full-size top:
# run_unit_gate.sh <unit> <netlist> [build folder]
set -euo pipefail

unit=${1:?unit name}
netlist=$(realpath "${2:?netlist}")
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${3:-$root/build/gate/$unit.unit}" && cd "${3:-$root/build/gate/$unit.unit}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
seeds=${SEEDS:-"1 2"}

for file in "$netlist" "$cells/dff.v" "$cells/empty.v" "$root/dv/gate/bmx_gate_macros.v"; do
  [ -s "$file" ] || { echo "unit gate: $file missing" >&2; exit 1; }
done
grep -q "^module $unit *(" "$netlist" || { echo "unit gate: no module $unit in $netlist" >&2; exit 1; }
combinational=$(ls "$cells"/*RVT*.v | grep -v _SEQ_)
[ -n "$combinational" ] || { echo "unit gate: no stdcell models in $cells" >&2; exit 1; }
gates="$netlist $combinational $cells/dff.v $cells/empty.v $root/dv/gate/bmx_gate_flops.v
  $root/dv/gate/bmx_gate_macros.v"

# the sizes match syn/config.mk; the unit's checker binds into nets the netlist
# no longer has, so it is left out
racc_rtl="rtl/bmx_fifo.v rtl/bmx_ram_sp.v rtl/bmx_racc_lzc.v rtl/bmx_racc_convert.v
  rtl/bmx_racc_fp_add.v rtl/bmx_racc_drain.v rtl/bmx_racc.v"
case $unit in
  bmx_array)
    top=tb_bmx_array tests=run
    sources="-GROWS=4 -GCOLS=4 -DBMX_GATE_NETLIST dv/unit/array/bmx_array_model_pkg.sv
      dv/unit/array/tb_bmx_array.sv $gates"
    ;;
  bmx_racc)
    top=tb_racc tests="basic random edges stall poison reset"
    sources="-GROWS=8 -DBMX_GATE_NETLIST dv/unit/racc/racc_model_pkg.sv dv/unit/racc/tb_racc.sv
      $gates"
    ;;
  bmx_row_acc)
    top=tb_racc tests="basic random edges stall poison reset"
    sources="-GROWS=8 -DBMX_GATE_ROW_UNIT dv/unit/racc/racc_model_pkg.sv dv/unit/racc/tb_racc.sv
      $racc_rtl $gates"
    ;;
  *)
    echo "unit gate: no unit bench for $unit" >&2
    exit 1
    ;;
esac

cd "$root"
# shellcheck disable=SC2086
verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style -Wno-MULTITOP \
  --x-assign unique --x-initial unique -Irtl/include -Mdir "$build" --top-module $top -o $top \
  $sources >"$build/build.log" 2>&1 || {
  tail -n 30 "$build/build.log"
  echo "unit gate: $unit does not build" >&2
  exit 1
}

status=0
for test in $tests; do
  for seed in $seeds; do
    plusargs="+verilator+rand+reset+2 +verilator+seed+$seed"
    [ "$test" = run ] || plusargs="$plusargs +test=$test +seed=$seed"
    # shellcheck disable=SC2086
    "$build/$top" $plusargs >"$build/$test.$seed.log" 2>&1 || true
    if grep -q '^PASS' "$build/$test.$seed.log" && ! grep -q '^FAIL' "$build/$test.$seed.log"; then
      echo "PASS $unit netlist $test seed $seed"
    else
      echo "FAIL $unit netlist $test seed $seed"
      grep -m 3 -e ERROR -e FAIL "$build/$test.$seed.log" | sed 's/^/    /'
      status=1
    fi
  done
done
exit $status
