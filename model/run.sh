#!/bin/bash
# Builds and runs every Murphi model; any error, deadlock, liveness failure or
# cover statement that is not hit fails.
set -euo pipefail

# rumur is a Debian package, installed here on a machine that lacks it
if ! command -v rumur >/dev/null; then
  apt-get update -qq
  apt-get install -y -qq rumur >/dev/null
fi

out=${1:-build/model}
mkdir -p "$out"
status=0
for m in "$(dirname "$0")"/*.m; do
  name=$(basename "$m" .m)
  # one thread keeps the run reproducible and the machine shared, and unpacked
  # states read faster than they hash
  rumur --threads 1 --pack-state off --deadlock-detection stuck --output "$out/$name.c" "$m"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  if ! timeout 300 "$out/$name" > "$out/$name.log" 2>&1; then
    echo "$name: FAILED (see $out/$name.log)"
    status=1
    continue
  fi
  if grep -q "not hit" "$out/$name.log" || ! grep -q "No error found" "$out/$name.log"; then
    echo "$name: FAILED (see $out/$name.log)"
    status=1
    continue
  fi
  echo "$name: $(grep -E 'states,' "$out/$name.log" | sed 's/^\s*//')"
done
exit $status
