#!/usr/bin/env bash
# make place UNIT=<unit>: the stock flow through global placement, then the
# slow-corner report of syn/place_report.tcl
set -euo pipefail

unit=${1:?unit name}
work=$(realpath -m "${2:-build/pnr/$unit}")
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
for tool in yosys openroad make; do
  command -v $tool >/dev/null || { echo "place: $tool not found" >&2; exit 1; }
done
[ -f "$FLOW_HOME/Makefile" ] || { echo "place: no flow in $FLOW_HOME" >&2; exit 1; }

export TMPDIR=/tmp
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" UNIT="$unit"
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
mkdir -p "$work"

/usr/bin/time -v -o "$work/place.time" "${flow[@]}" place
"${flow[@]}" run RUN_SCRIPT="$PWD/syn/place_report.tcl" RUN_LOG_NAME_STEM=bmx_place_report

report=$work/reports/asap7/$unit/base/bmx_place_timing.txt
[ -s "$report" ] || { echo "place: $report missing" >&2; exit 1; }
for key in wc_setup_wns_ps wc_setup_tns_ps bc_hold_wns_ps bc_hold_failing_endpoints; do
  grep -q "^$key -\?[0-9]" "$report" || { echo "place: no $key in $report" >&2; exit 1; }
done
[ "$(grep -c '^path ' "$report")" -ge 1 ] || { echo "place: no paths in $report" >&2; exit 1; }
grep -E 'Elapsed|Maximum resident' "$work/place.time"
cat "$report"
