#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# sweep.sh
# Random top-level tests on many seeds
# -----------------------------------------------------------------------------

set -uo pipefail

# Seeds per test in Verilator, the first quarter of them also in the second
# simulator, each run for the given cycle count
seeds=${LHN_SWEEP_SEEDS:-20}
cycles=${LHN_SWEEP_CYCLES:-20000}
first_seed=${LHN_SWEEP_FIRST_SEED:-1000}
sim2_seeds=${LHN_SWEEP_SIM2_SEEDS:-$(( (seeds + 3) / 4 ))}
[[ -z ${LHN_SIM2_NAME:-} ]] && sim2_seeds=0
selected=${LHN_TESTS:-}
sims=${LHN_SIMS:-verilator ${LHN_SIM2_NAME:-}}
test_list=dv/top/tests.txt

export LHN_RUN_LIMIT=${LHN_RUN_LIMIT:-3600}
runner=dv/run_tests.sh

# Results and logs in a folder of this sweep, builds shared with the test runs
export LHN_RUN_DIR=${LHN_RUN_DIR:-$PWD/build/sim/sweep.$(date -u +%Y%m%d-%H%M%S).$$}
results=$LHN_RUN_DIR/results
rm -rf "$results" "$LHN_RUN_DIR/builds"
mkdir -p "$results"

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

# One job per random test scenario, taken from the test list, so that two
# lines running one scenario on other seeds count once
declare -A seen
jobs_file=$results/jobs
: >"$jobs_file"
while read -r -a fields; do
  [[ ${#fields[@]} -eq 0 || ${fields[0]} == \#* ]] && continue
  [[ ${fields[0]} == known ]] && fields=("${fields[@]:1}")
  top=${fields[1]}
  file_list=${fields[2]}
  scenario=
  plusargs=()
  for plusarg in "${fields[@]:3}"; do
    case $plusarg in
      +test=*) scenario=${plusarg#+test=}; plusargs+=("$plusarg") ;;
      +seed=* | +cycles=* | +sim2_cycles=*) ;;
      *) plusargs+=("$plusarg") ;;
    esac
  done
  [[ $scenario == rand_* ]] || continue
  [[ -n $selected && " $selected " != *" $scenario "* ]] && continue
  [[ -n ${seen[$scenario]:-} ]] && continue
  seen[$scenario]=1

  for ((index = 0; index < seeds; index++)); do
    seed=$((first_seed + index))
    for sim in $sims; do
      [[ $sim != verilator && $index -ge $sim2_seeds ]] && continue
      name=sweep.$scenario.$seed
      printf '%s\0' --job "$results/$name.$sim" "$name" "$sim" "$top" "$file_list" "$seed" \
        "${plusargs[@]}" +seed="$seed" +cycles="$cycles" >"$results/$name.$sim.args"
      order=1
      [[ $sim == verilator ]] && order=2
      echo "$order $index $name.$sim" >>"$jobs_file"
    done
  done
  echo "$top $file_list" >>"$results/benches"
done <"$test_list"

if [[ ! -s $jobs_file ]]; then
  echo "sweep: no random test selected"
  echo "0 passed, 1 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# Every bench is built again, as in the test run, so that no stale build is used
if [[ " $sims " == *" verilator "* ]]; then
  sort -u "$results/benches" | while read -r top file_list; do
    "$runner" --build "$top" "$file_list"
  done
fi

# The slower runs of the second simulator go first, so that they do not end the
# queue, and seed by seed, so that a sweep cut short has run every scenario
jobs=${LHN_JOBS:-2}
sort -s -k1,1n -k2,2n "$jobs_file" | cut -d' ' -f3 >"$results/queue"
xargs -P "$jobs" -I {} sh -c 'xargs -0 -a "$1.args" bash "$2"' _ "$results/{}" "$runner" <"$results/queue"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

passed=0
failed=0
while read -r _ _ job; do
  verdict=FAIL
  detail="no result"
  [[ -s $results/$job ]] && read -r verdict detail <"$results/$job"
  if [[ $verdict == PASS ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    printf '%-12s %s\n' "$verdict" "$job: $detail"
  fi
done <"$jobs_file"

echo "sweep: $seeds seeds from $first_seed, $cycles cycles, $sim2_seeds seeds in the second simulator"
echo "run folder: $LHN_RUN_DIR"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
