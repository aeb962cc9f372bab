#!/bin/bash
# Builds and runs every Murphi model; any error, deadlock or uncovered cover
# statement fails.
set -euo pipefail
out=${1:-build/model}
mkdir -p "$out"
status=0
for m in "$(dirname "$0")"/*.m; do
  name=$(basename "$m" .m)
  # the pipeline model's clock rule is always enabled, so a stuck pipeline
  # shows as a state that only steps to itself
  deadlock=stuck
  if [ "$name" = bmx_seq_pipe ]; then
    deadlock=stuttering
  fi
  rumur --deadlock-detection "$deadlock" --output "$out/$name.c" "$m"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if ! timeout 300 "$out/$name" > "$out/$name.log" 2>&1; then
    echo "$name: FAILED (see $out/$name.log)"
    status=1
    continue
  fi
  if grep -q "hit 0 times" "$out/$name.log" || ! grep -q "No error found" "$out/$name.log"; then
    echo "$name: FAILED (see $out/$name.log)"
    status=1
    continue
  fi
  echo "$name: $(grep -E 'states,' "$out/$name.log" | sed 's/^\s*//')"
done
exit $status
