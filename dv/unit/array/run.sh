#!/bin/sh
# usage: run.sh [test ...]   (SEEDS="1 2 3" to change the seeds)
exec "$(dirname "$0")/../../scripts/run_unit.sh" --unit array "$@"
