#!/usr/bin/env bash
# make synth: full-size hierarchical synthesis with the flow's own yosys
# script and config.mk, then opensta at the slow corner
set -euo pipefail

out=$(realpath -m "${1:-build/synth}")
: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}"
for tool in yosys sta make; do
  command -v $tool >/dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
export TMPDIR=/tmp
mkdir -p "$out"

# the mac cell and the row accumulate unit are synthesized once each, and the
# top with both as black boxes, so that 1,024 cells and 32 row units share
# one netlist each
parts="bmx_mac_cell bmx_row_acc bmx_top"
netlists=""
for part in $parts; do
  work=$out/$part
  results=$work/results/asap7/$part/base
  /usr/bin/time -v -o "$out/$part.time" \
    make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" UNIT=$part \
    WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}" "$results/1_2_yosys.v" \
    >"$out/$part.log" 2>&1 || { tail -20 "$out/$part.log" >&2; exit 1; }
  [ -s "$results/1_2_yosys.v" ] || { echo "synth: no netlist for $part" >&2; exit 1; }
  cp "$work/reports/asap7/$part/base/synth_stat.txt" "$out/$part.stat.txt"
  netlists="$netlists $results/1_2_yosys.v"
done

platform=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120; do
  libs="$libs $platform/asap7sc7p5t_$name.lib.gz"
done
libs="$libs $platform/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
for name in fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 \
  fakeregfile_64x64 fakeregfile_32x46; do
  libs="$libs $platform/$name.lib"
done
for file in $libs; do
  [ -f "$file" ] || { echo "synth: $file missing" >&2; exit 1; }
done

SYNTH_OUT=$out SYNTH_TOP=bmx_top SYNTH_LIBS=$libs SYNTH_NETLISTS=$netlists \
  /usr/bin/time -v -o "$out/sta.time" sta -no_init -no_splash -exit syn/sta.tcl \
  >"$out/sta.log" 2>&1 || { tail -20 "$out/sta.log" >&2; exit 1; }
for file in units.txt cells.txt; do
  [ -s "$out/$file" ] || { echo "synth: $out/$file missing" >&2; exit 1; }
done

for part in $parts sta; do
  grep -E 'Elapsed|Maximum resident' "$out/$part.time" | sed "s/^\s*/$part: /"
done
cat "$out/cells.txt" "$out/units.txt"
