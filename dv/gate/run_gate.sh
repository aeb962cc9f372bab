#!/usr/bin/env bash
# icarus run of a unit's netlist from unknown flop state through reset:
# run_gate.sh <unit> <netlist> [build folder]
set -euo pipefail

unit=${1:?unit name}
netlist=${2:?netlist}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=$(mkdir -p "${3:-$root/build/gate/$unit}" && cd "${3:-$root/build/gate/$unit}" && pwd)
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
bench=$root/dv/gate/${unit}_gate_tb.v

for tool in iverilog vvp; do
  command -v $tool >/dev/null || { echo "gate: $tool not found" >&2; exit 1; }
done
for file in "$netlist" "$bench" "$cells/empty.v"; do
  [ -s "$file" ] || { echo "gate: $file missing" >&2; exit 1; }
done
models=("$cells"/*RVT*.v)
[ -s "${models[0]}" ] || { echo "gate: no stdcell models in $cells" >&2; exit 1; }

iverilog -g2005 -o "$build/gate.vvp" -I "$root/rtl/include" -s "${unit}_gate_tb" \
  "$bench" "$root/dv/gate/bmx_gate_reset.v" "$root/dv/gate/bmx_gate_macros.v" \
  "$cells/empty.v" "${models[@]}" "$netlist" >"$build/build.log" 2>&1 || {
  cat "$build/build.log"
  echo "gate: $unit does not build" >&2
  exit 1
}

vvp -n "$build/gate.vvp" >"$build/run.log" 2>&1 || true
grep -v '^VCD' "$build/run.log" | head -20
if grep -q '^FAIL' "$build/run.log" || ! grep -q '^PASS' "$build/run.log"; then
  echo "gate: $unit fails ($netlist)" >&2
  exit 1
fi
echo "gate: $unit passes ($netlist)"
