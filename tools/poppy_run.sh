#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# poppy_run.sh
# Compile and run one test in the second simulator
# -----------------------------------------------------------------------------

set -uo pipefail

top=$1
file_list=$2
seed=$3
shift 3

# One thread each, because the test runner fills every core with tests. The
# cache keeps the compiled bench, so that only the first test of a bench
# compiles it.
cache=()
[[ -n ${LHN_SIM2_CACHE:-} ]] && cache=(--cache "$LHN_SIM2_CACHE")
status=$(mktemp)
trap 'rm -f "$status"' EXIT

# With LHN_STOP_AT_ERROR set the first error ends the run, which is enough for
# a verdict where any error fails the test
stop=()
[[ -n ${LHN_STOP_AT_ERROR:-} ]] && stop=(--stop-after-errors 1)

poppy sim --timescale 1ns/1ps -f "$file_list" --top "$top" --seed "$seed" --threads 1 \
  --build-threads 1 "${cache[@]}" "${stop[@]}" --status "$status" "$@"
code=$?

# Exit 3 tells the runner that the sources did not build
read -r outcome _ <"$status" || outcome=
[[ $outcome == refused ]] && exit 3
exit $code
