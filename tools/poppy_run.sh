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

# Each run is pinned to a core of its own, found through a lock per core that
# every run on the machine shares. With a second core free, the simulator's
# helper thread keeps it busy, which nearly doubles the CPU time of a run and
# does not shorten it. When every core is held, as on a machine loaded by
# other work, the run shares a core picked by its process number instead.
mapfile -t cpus < <(taskset -pc $$ | awk -F': ' '{
    n = split($2, ranges, ",")
    for (i = 1; i <= n; i++) {
      m = split(ranges[i], bounds, "-")
      for (c = bounds[1]; c <= bounds[m]; c++) print c
    } }')
pin=()
for cpu in "${cpus[@]}"; do
  exec {core_lock}>"${TMPDIR:-/tmp}/lhn_core_$cpu.lock"
  if flock -n "$core_lock"; then
    pin=(taskset -c "$cpu")
    break
  fi
  exec {core_lock}>&-
done
[[ ${#pin[@]} -eq 0 && ${#cpus[@]} -gt 0 ]] && pin=(taskset -c "${cpus[$(($$ % ${#cpus[@]}))]}")

"${pin[@]}" poppy sim --timescale 1ns/1ps -f "$file_list" --top "$top" --seed "$seed" --threads 1 \
  --build-threads 1 "${cache[@]}" "${stop[@]}" --status "$status" "$@"
code=$?

# Exit 3 tells the runner that the sources did not build
read -r outcome _ <"$status" || outcome=
[[ $outcome == refused ]] && exit 3
exit $code
