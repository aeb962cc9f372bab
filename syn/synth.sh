#!/usr/bin/env bash
# make synth: yosys onto asap7 with the sram macros as black boxes, then
# opensta at 450 MHz at the slow corner
set -euo pipefail

out=${1:-build/synth}
platform=${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow}/platforms/asap7
mkdir -p "$out/lib"
export TMPDIR=/tmp
export SYNTH_OUT=$out
# a single unit can be run with SYNTH_TOP, for example bmx_racc
export SYNTH_TOP=${SYNTH_TOP:-bmx_top}
export SYNTH_ARGS=${SYNTH_ARGS:-}

# slow corner libraries, unpacked once
stdcell_libs=""
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  lib=$out/lib/asap7sc7p5t_$name.lib
  if [ ! -s "$lib" ]; then
    if [ -f "$platform/lib/NLDM/asap7sc7p5t_$name.lib.gz" ]; then
      zcat "$platform/lib/NLDM/asap7sc7p5t_$name.lib.gz" >"$lib"
    else
      cp "$platform/lib/NLDM/asap7sc7p5t_$name.lib" "$lib"
    fi
  fi
  stdcell_libs="$stdcell_libs $lib"
done
macro_libs=""
for name in fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 \
  fakeregfile_64x64 fakeregfile_32x46; do
  macro_libs="$macro_libs $platform/lib/NLDM/$name.lib"
done
export SYNTH_STDCELL_LIBS=$stdcell_libs
export SYNTH_MACRO_LIBS=$macro_libs

# the mac cell and its decoder are read on their own
grep -v -e 'bmx_mac_cell\.v' -e 'bmx_array_decode\.v' "${SYNTH_FILELIST:-rtl/bmx.f}" >"$out/top.f"

(
  ulimit -v 14000000
  /usr/bin/time -v -o "$out/yosys.time" \
    yosys -q -l "$out/yosys.log" -c syn/synth.tcl
)
/usr/bin/time -v -o "$out/sta.time" sta -no_init -no_splash -exit syn/sta.tcl >"$out/sta.log" 2>&1

for step in yosys sta; do
  grep -E 'Elapsed|Maximum resident' "$out/$step.time" | sed "s/^\s*/$step: /"
done
grep -E 'Number of cells|fakeram|fakeregfile|bmx_mac_cell' "$out/stat.txt" || true
cat "$out/tns.txt" "$out/units.txt"
