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

# the joined netlist is linked whole to count its cells, and the top is timed
# with each repeated unit replaced by a timing model from the unit's own
# netlist, because timing all 2.6 million cells flat takes more memory in
# opensta than the shared machine has to spare
rm -f "$out"/*.lib "$out"/*.slack.txt "$out"/*.paths.txt \
  "$out"/{joined_cells,units,tns,unit_paths}.txt
python3 syn/strip_params.py "$(netlist bmx_top)" "$out/bmx_top.joined.v" $repeated \
  >"$out/strip.log" || exit 1
joined=""
for part in $repeated; do
  joined="$joined $(netlist $part)"
done
run_sta joined syn/sta_link.tcl SYNTH_TOP=bmx_top SYNTH_REPEATED="$repeated" \
  SYNTH_NETLISTS="$joined $out/bmx_top.joined.v"
for unit in $repeated; do
  run_sta $unit syn/sta_unit.tcl SYNTH_UNIT=$unit SYNTH_NETLIST="$(netlist $unit)"
  for file in $unit.slack.txt $unit.paths.txt $unit.lib; do
    [ -s "$out/$file" ] || { echo "synth: $out/$file missing" >&2; exit 1; }
  done
done
run_sta bmx_top syn/sta.tcl SYNTH_TOP=bmx_top SYNTH_REPEATED="$repeated" \
  SYNTH_NETLIST="$out/bmx_top.joined.v"

# every report line: the total and each top-level unit, then each of these
# units, the output ports and each repeated unit
grep -q '^total .* cells ' "$out/joined_cells.txt" || { echo "synth: no total cells" >&2; exit 1; }
top_units=$(($(grep -c ' cells .* macros$' "$out/joined_cells.txt") - 1))
repeated_lines=$(grep -c ' macros each, [0-9]* instances$' "$out/joined_cells.txt" || true)
[ "$repeated_lines" -eq "$(wc -w <<<"$repeated")" ] ||
  { echo "synth: $repeated_lines repeated units in joined_cells.txt" >&2; exit 1; }
expected=$((top_units + 1 + $(wc -w <<<"$repeated")))
units=$(grep -c 'worst slack .* tns .* failing' "$out/units.txt" || true)
[ "$top_units" -gt 0 ] && [ "$units" -eq "$expected" ] ||
  { echo "synth: units.txt has $units of $expected lines" >&2; exit 1; }
[ -s "$out/unit_paths.txt" ] || { echo "synth: $out/unit_paths.txt missing" >&2; exit 1; }
for key in worst tns; do
  grep -q "^$key -\?[0-9]" "$out/tns.txt" || { echo "synth: no $key in tns.txt" >&2; exit 1; }
done

for part in $parts; do
  grep -E 'Elapsed|Maximum resident' "$out/$part.time" | sed "s/^\s*/$part synthesis: /"
done
for name in joined $parts; do
  grep -E 'Elapsed|Maximum resident' "$out/$name.sta.time" | sed "s/^\s*/$name sta: /"
done
cat "$out/joined_cells.txt" "$out/units.txt" "$out/tns.txt"
