#!/usr/bin/env bash
# make pnr UNIT=<unit>: the stock flow through clock tree, routing and the
# final report for each unit named, the routed checks of syn/pnr_report.tcl,
# the reset check of the routed netlist and one top-level test with it, or
# its unit testbench for a unit laid out at a reduced size
set -euo pipefail

[ $# -ge 1 ] || { echo "pnr: no unit named" >&2; exit 1; }
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
for tool in yosys openroad klayout make iverilog verilator; do
  command -v $tool >/dev/null || { echo "pnr: $tool not found" >&2; exit 1; }
done
[ -f "$FLOW_HOME/Makefile" ] || { echo "pnr: no flow in $FLOW_HOME" >&2; exit 1; }
export TMPDIR=/tmp
build=${BUILD:-build}
matrix_test=${PNR_TOP_TEST:-int8_32 1}
attention_test=${PNR_TOP_TEST:-att_single_bf16_r8 5}

status=0
for unit in "$@"; do
  work=$(realpath -m "$build/pnr/$unit")
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" UNIT="$unit"
    WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
  logs=$work/logs/asap7/$unit/base
  mkdir -p "$work"
  report=$work/reports/asap7/$unit/base/bmx_route_checks.txt
  rm -f "$report"

  # a failed stage still shows its time, memory and last log lines
  if ! "${flow[@]}" finish; then
    "${flow[@]}" --no-print-directory elapsed || true
    last=$(ls -t "$logs"/*.log 2>/dev/null | head -1)
    [ -n "$last" ] && tail -n 20 "$last"
    echo "pnr: $unit fails: flow stopped in ${last##*/}" >&2
    status=1
    continue
  fi
  "${flow[@]}" run RUN_SCRIPT="$PWD/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=bmx_route_report || true

  # wall time and peak memory summed over the flow's own stage logs, so a
  # run that resumes from an earlier place counts every stage once
  total=$("${flow[@]}" --no-print-directory elapsed | awk '$1 == "Total" { print $2, $3 }')
  [ -s "$report" ] && [ -n "$total" ] || {
    echo "pnr: $unit fails: report or stage times missing" >&2
    status=1
    continue
  }
  # the electrical checks as the flow's final report counted them
  awk '/^max slew violation count [0-9]+$/ { print "max_slew_violations", $NF }
    /^max cap violation count [0-9]+$/ { print "max_capacitance_violations", $NF }
    /^max fanout violation count [0-9]+$/ { print "max_fanout_violations", $NF }' \
    "$work/reports/asap7/$unit/base/6_finish.rpt" >>"$report" || true
  echo "flow_time_s ${total% *}" >>"$report"
  echo "peak_memory_mb ${total#* }" >>"$report"
  cat "$report"

  # every check must be present and met, setup and hold at both corners
  awk -v unit="$unit" '
    $1 == "instances" && $2 ~ /^[0-9]+$/ { seen["instances"] = 1 }
    $1 == "antenna_violating_nets" && $2 ~ /^[0-9]+$/ { seen[$1] = 1 }
    $1 ~ /^(unrouted_nets|drc_violations|max_(slew|capacitance|fanout)_violations)$/ {
      seen[$1] = 1
      if ($2 !~ /^[0-9]+$/ || $2 != 0) bad = bad " " $1 " " $2
    }
    $1 ~ /^(wc|bc)_(setup|hold)_wns_ps$/ {
      seen[$1] = 1
      if ($2 !~ /^-?[0-9]+$/ || $2 < 0) bad = bad " " $1 " " $2
    }
    END {
      n = split("instances unrouted_nets drc_violations antenna_violating_nets " \
        "max_slew_violations max_capacitance_violations max_fanout_violations " \
        "wc_setup_wns_ps wc_hold_wns_ps bc_setup_wns_ps bc_hold_wns_ps", keys, " ")
      for (i = 1; i <= n; i++) if (!(keys[i] in seen)) bad = bad " no " keys[i]
      if (bad != "") { print "pnr: " unit " fails:" bad > "/dev/stderr"; exit 1 }
      print "pnr: " unit " routed checks pass"
    }' "$report" || status=1

  netlist=$work/results/asap7/$unit/base/6_final.v
  top_test=$matrix_test
  case $unit in
    bmx_att_*) top_test=$attention_test ;;
  esac
  dv/gate/run_gate.sh "$unit" "$netlist" "$build/gate/$unit.routed" || status=1
  # the array and the row units are laid out at a reduced size, which the
  # full-size top cannot take, so their netlists run in their unit benches
  case $unit in
    bmx_array | bmx_racc)
      dv/gate/run_unit_gate.sh "$unit" "$netlist" "$build/gate/$unit.unit" || {
        echo "pnr: $unit fails: unit testbench with the routed netlist" >&2
        status=1
      }
      ;;
    *)
      # shellcheck disable=SC2086
      dv/gate/run_top.sh "$unit" "$netlist" $top_test "$build/gate/$unit.top" || {
        echo "pnr: $unit fails: top-level test $top_test with the routed netlist" >&2
        status=1
      }
      ;;
  esac
done
exit $status
