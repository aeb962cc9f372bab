#!/usr/bin/env bash
# one top-level test under verilator with a unit replaced by its netlist:
# run_top.sh <unit> <netlist> <test> <seed> [build folder]
set -euo pipefail

unit=${1:?unit name}
netlist=$(realpath "${2:?netlist}")
test=${3:?test name}
seed=${4:?seed}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${5:-$root/build/gate/$unit.top}" && cd "${5:-$root/build/gate/$unit.top}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

for file in "$netlist" "$cells/dff.v" "$cells/empty.v" "$root/dv/gate/bmx_gate_macros.v"; do
  [ -s "$file" ] || { echo "top: $file missing" >&2; exit 1; }
done
grep -q "^module $unit *(" "$netlist" || { echo "top: no module $unit in $netlist" >&2; exit 1; }

# an attention unit runs in the attention engine's top
list=bmx.f bench=matrix
case $unit in
  bmx_att_*) list=bmx_att.f bench=att ;;
esac

# the unit's own rtl file leaves, every other unit stays rtl; the flops come
# from the flow's dff.v and the stand-in, because the platform's sequential
# model is a udp table
rtl=$(sed -e "s|^rtl/|$root/rtl/|" "$root/rtl/$list" | grep -v -e '^ *$' -e "/$unit\.v\$")
combinational=$(ls "$cells"/*RVT*.v | grep -v _SEQ_)

# a checker file that binds into the unit reads its internal nets, which the
# netlist no longer has, so the whole file leaves this build
dropped=$(grep -l "^bind $unit " "$root"/dv/checkers/*.sv || true)
checkers=$(ls "$root"/dv/checkers/*.sv | grep -v -x -F "$dropped")
echo "top: checkers left out: $(echo $dropped | xargs -r -n 1 basename | tr '\n' ' ')"
[ -n "$combinational" ] || { echo "top: no stdcell models in $cells" >&2; exit 1; }

echo "$test $seed" >"$build/case.list"
RTL_FILES="$rtl $netlist $combinational $cells/dff.v $cells/empty.v $root/dv/gate/bmx_gate_flops.v
  $root/dv/gate/bmx_gate_macros.v" \
  CHECKER_FILES="$checkers" VFLAGS="-Wno-MULTITOP" BENCH=$bench \
  "$root/dv/scripts/run_tests.sh" "$build" "$build/case.list" "${JOBS:-2}"
