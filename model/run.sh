#!/bin/bash
# Builds and runs every Murphi model; any error, deadlock, liveness failure or
# cover statement that is not hit fails. The attention ordering model is also
# run once without the rule that issues a job's last V read before the next
# job's first read, and must then find the deadlock of review case A2.
#
# usage: model/run.sh [-D NAME=VALUE]... [build folder [model.m...]]
# Each -D sets a constant of the models given, for example
#   model/run.sh -D APPEND_HOLD=false build/model/variant model/bmx_att_order.m
set -euo pipefail

# rumur is a Debian package, installed here on a machine that lacks it
if ! command -v rumur >/dev/null; then
  apt-get update -qq
  apt-get install -y -qq rumur >/dev/null
fi

defines=()
while [ "${1:-}" = -D ]; do
  defines+=("$2")
  shift 2
done
out=${1:-build/model}
[ $# -gt 0 ] && shift
if [ $# -gt 0 ]; then
  models=("$@")
else
  models=("$(dirname "$0")"/*.m)
fi
mkdir -p "$out"

# build: source model, output name, then NAME=VALUE constants to set
build() {
  local src=$1 name=$2 expr=() d
  shift 2
  for d in "$@"; do
    if ! grep -q "^  ${d%%=*}: " "$src"; then
      echo "$name: no constant ${d%%=*} in $src"
      return 1
    fi
    expr+=(-e "s/^  ${d%%=*}: .*;/  ${d%%=*}: ${d#*=};/")
  done
  if [ ${#expr[@]} -gt 0 ]; then
    sed "${expr[@]}" "$src" > "$out/$name.m" || return 1
  else
    cp "$src" "$out/$name.m" || return 1
  fi
  # one thread keeps the run reproducible and the machine shared, and unpacked
  # states read faster than they hash
  rumur --threads 1 --pack-state off --deadlock-detection stuck --output "$out/$name.c" "$out/$name.m" \
    && cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
}

status=0
for m in "${models[@]}"; do
  name=$(basename "$m" .m)
  if ! build "$m" "$name" ${defines[@]+"${defines[@]}"}; then
    echo "$name: FAILED to build"
    status=1
    continue
  fi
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

# the A2 deadlock must be found once its rule is removed
if [ $# -eq 0 ] && [ ${#defines[@]} -eq 0 ]; then
  name=bmx_att_order_a2
  if ! build "$(dirname "$0")/bmx_att_order.m" "$name" LAST_V_FIRST=false SCENARIO=1; then
    echo "$name: FAILED to build"
    status=1
  elif timeout 300 "$out/$name" > "$out/$name.log" 2>&1 \
    || ! grep -q "^\s*deadlock$" "$out/$name.log"; then
    echo "$name: FAILED, the A2 deadlock was not found (see $out/$name.log)"
    status=1
  else
    echo "$name: deadlock found as expected (trace in $out/$name.log)"
  fi
fi
exit $status
