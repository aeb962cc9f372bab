#!/usr/bin/env bash
# make synth: full-size hierarchical synthesis of SYNTH_TOP (bmx_top or
# bmx_att_top) with the flow's own yosys script and config.mk, then opensta at
# the slow corner
set -euo pipefail

out=$(realpath -m "${1:-build/synth}")
top=${SYNTH_TOP:-bmx_top}
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
for tool in yosys slang sta make python3; do
  command -v $tool >/dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
export TMPDIR=/tmp
mkdir -p "$out"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk")

# every repeated unit that the matrix top black-boxes is synthesized once on
# its own, so that its instances share one netlist; the attention top has none
repeated=$("${flow[@]}" UNIT="$top" WORK_HOME="$out/$top" print-SYNTH_BLACKBOXES \
  | sed -n 's/^SYNTH_BLACKBOXES: *//p')
[ -n "$repeated" ] || [ "$top" != bmx_top ] || { echo "synth: no black boxes for bmx_top" >&2; exit 1; }
parts="$repeated $top"
for part in $parts; do
  work=$out/$part
  results=$work/results/asap7/$part/base
  /usr/bin/time -v -o "$out/$part.time" \
    "${flow[@]}" UNIT=$part WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}" "$results/1_2_yosys.v" \
    >"$out/$part.log" 2>&1 || { tail -20 "$out/$part.log" >&2; exit 1; }
  [ -s "$results/1_2_yosys.v" ] || { echo "synth: no netlist for $part" >&2; exit 1; }
  cp "$work/reports/asap7/$part/base/synth_stat.txt" "$out/$part.stat.txt"
done
netlist() {
  echo "$out/$1/results/asap7/$1/base/1_2_yosys.v"
}

# slow corner libraries, as the flow reads them
libs=$("${flow[@]}" UNIT="$top" WORK_HOME="$out/$top" print-WC_LIB_FILES \
  | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth: no slow corner libraries" >&2; exit 1; }
for file in $libs; do
  [ -f "$file" ] || { echo "synth: $file missing" >&2; exit 1; }
done

# opensta reads the netlists of the repeated units and the top, and links and
# times the whole design, which peaks at about 8 GiB
need=$((9 * 1024 * 1024))
free=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
[ "$free" -ge "$need" ] ||
  { echo "synth: $((free / 1024)) MiB available, opensta needs about 9 GiB" >&2; exit 1; }

rm -f "$out"/{cells,units,tns,unit_paths,worst_paths}.txt "$out/sta.log" "$out/sta.time"
netlists=""
if [ -n "$repeated" ]; then
  python3 syn/strip_params.py "$(netlist "$top")" "$out/$top.joined.v" $repeated \
    >"$out/strip.log"
  for part in $repeated; do
    netlists="$netlists $(netlist $part)"
  done
  netlists="$netlists $out/$top.joined.v"
else
  netlists=$(netlist "$top")
fi
SYNTH_OUT=$out SYNTH_TOP=$top SYNTH_REPEATED=$repeated SYNTH_LIBS=$libs \
  SYNTH_NETLISTS="$netlists" \
  /usr/bin/time -v -o "$out/sta.time" sta -no_init -no_splash -exit syn/sta.tcl \
  >"$out/sta.log" 2>&1 || { tail -20 "$out/sta.log" >&2; exit 1; }

# every report line: the total, each top-level unit and each repeated unit,
# then the slack of each top-level unit and the output ports
for file in cells units tns unit_paths worst_paths; do
  [ -s "$out/$file.txt" ] || { echo "synth: $out/$file.txt missing" >&2; exit 1; }
done
grep -q '^total .* cells .* macros$' "$out/cells.txt" || { echo "synth: no total cells" >&2; exit 1; }
for unit in $repeated; do
  grep -q "^$unit .* cells .* macros each, [0-9]* instances$" "$out/cells.txt" ||
    { echo "synth: no cell count for $unit" >&2; exit 1; }
done
units=$(awk '$1 != "total" && / cells .* macros$/ {print $1}' "$out/cells.txt")
[ -n "$units" ] || { echo "synth: no top-level unit in cells.txt" >&2; exit 1; }
for unit in $units outputs; do
  grep -q "^$unit .*worst slack .* tns .* failing .* unconstrained " "$out/units.txt" ||
    { echo "synth: no slack for $unit" >&2; exit 1; }
done
for key in worst tns; do
  grep -q "^$key -\?[0-9]" "$out/tns.txt" || { echo "synth: no $key in tns.txt" >&2; exit 1; }
done

for part in $parts sta; do
  grep -E 'Elapsed|Maximum resident' "$out/$part.time" | sed "s/^\s*/$part: /"
done
cat "$out/cells.txt" "$out/units.txt" "$out/tns.txt" "$out/worst_paths.txt"
