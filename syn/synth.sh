#!/usr/bin/env bash
# make synth: full-size hierarchical synthesis with the flow's own yosys
# script and config.mk, then opensta at the slow corner
set -euo pipefail

out=$(realpath -m "${1:-build/synth}")
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
for tool in yosys slang sta make python3; do
  command -v $tool >/dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
export TMPDIR=/tmp
mkdir -p "$out"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk")

# every repeated unit that the top black-boxes is synthesized once on its own,
# so that its instances share one netlist
repeated=$("${flow[@]}" UNIT=bmx_top WORK_HOME="$out/bmx_top" print-SYNTH_BLACKBOXES \
  | sed -n 's/^SYNTH_BLACKBOXES: //p')
[ -n "$repeated" ] || { echo "synth: no black boxes for bmx_top" >&2; exit 1; }
parts="$repeated bmx_top"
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
libs=$("${flow[@]}" UNIT=bmx_top WORK_HOME="$out/bmx_top" print-WC_LIB_FILES \
  | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth: no slow corner libraries" >&2; exit 1; }
for file in $libs; do
  [ -f "$file" ] || { echo "synth: $file missing" >&2; exit 1; }
done

run_sta() {
  local name=$1 script=$2
  shift 2
  env SYNTH_OUT="$out" SYNTH_LIBS="$libs" "$@" \
    /usr/bin/time -v -o "$out/$name.sta.time" sta -no_init -no_splash -exit "$script" \
    >"$out/$name.sta.log" 2>&1 || { tail -20 "$out/$name.sta.log" >&2; exit 1; }
}

# the top is timed with each repeated unit replaced by a timing model
# extracted from that unit's own netlist, because the flat full-size
# netlist needs more memory in opensta than the machine has to spare
rm -f "$out"/*.lib "$out"/*.cells.txt "$out"/*.slack.txt "$out"/*.paths.txt \
  "$out"/{cells,units,tns,unit_paths}.txt
python3 syn/strip_params.py "$(netlist bmx_top)" "$out/bmx_top.joined.v" $repeated \
  >"$out/strip.log" || exit 1
for unit in $repeated; do
  run_sta $unit syn/sta_unit.tcl SYNTH_UNIT=$unit SYNTH_NETLIST="$(netlist $unit)"
  for file in $unit.cells.txt $unit.slack.txt $unit.lib; do
    [ -s "$out/$file" ] || { echo "synth: $out/$file missing" >&2; exit 1; }
  done
done
run_sta bmx_top syn/sta.tcl SYNTH_TOP=bmx_top SYNTH_REPEATED="$repeated" \
  SYNTH_NETLIST="$out/bmx_top.joined.v"

# every report line
units=$(grep -c 'worst slack' "$out/units.txt" || true)
[ "$units" -ge 9 ] || { echo "synth: units.txt has $units unit lines" >&2; exit 1; }
grep -q '^total ' "$out/cells.txt" || { echo "synth: no total in cells.txt" >&2; exit 1; }
for key in worst tns; do
  grep -q "^$key -\?[0-9]" "$out/tns.txt" || { echo "synth: no $key in tns.txt" >&2; exit 1; }
done

for part in $parts; do
  grep -E 'Elapsed|Maximum resident' "$out/$part.time" | sed "s/^\s*/$part synthesis: /"
  grep -E 'Elapsed|Maximum resident' "$out/$part.sta.time" | sed "s/^\s*/$part sta: /"
done
cat "$out/cells.txt"
cat "$out"/*.slack.txt "$out/units.txt" "$out/tns.txt"
