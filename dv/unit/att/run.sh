#!/bin/sh
# usage: run.sh softmax|pv [test ...]   (SEEDS="1 2 3" to change the seeds)
unit=${1:?usage: run.sh softmax|pv [test ...]}
shift
exec "$(dirname "$0")/../../scripts/run_unit.sh" --unit "att_$unit" "$@"
