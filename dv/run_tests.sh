#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run_tests.sh
# Build and run the test lists in each simulator
# -----------------------------------------------------------------------------

set -uo pipefail

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

# Wall-clock limits in seconds, for one build and for one run. The top-level
# bench with coverage was cut off at 1,800 s on a loaded machine, and on 2
# cores it shares them with the runs of the second simulator.
compile_limit=${LHN_COMPILE_LIMIT:-3600}
run_limit=${LHN_RUN_LIMIT:-900}

# One job per core, but at most one per 4 GB of memory, because a top-level
# run of the second simulator can take over 4 GB
memory_jobs=$(awk '/^MemTotal/ { print int($2 / (4 * 1024 * 1024)) }' /proc/meminfo)
jobs=${LHN_JOBS:-$(( $(nproc) < memory_jobs ? $(nproc) : (memory_jobs > 0 ? memory_jobs : 1) ))}

sims=${LHN_SIMS:-verilator}
selected=${LHN_TESTS:-}
sim2_name=${LHN_SIM2_NAME:-}
sim2_run=${LHN_SIM2_RUN:+$(realpath "$LHN_SIM2_RUN")}
coverage=${LHN_COVERAGE:-}
build_root=$PWD/build/${coverage:+coverage/}sim

# The second simulator makes its cache folder but not the folders above it,
# and without them it compiles every test again without a word
export LHN_SIM2_CACHE=$build_root/$sim2_name/cache
[[ -n $sim2_name ]] && mkdir -p "$LHN_SIM2_CACHE"

# The builds are shared by every run of the tree, and each run keeps its
# results, logs and build marks in a folder of its own, so that two runs at
# once do not overwrite each other. The jobs find it through LHN_RUN_DIR.
export LHN_RUN_DIR=${LHN_RUN_DIR:-$build_root/run.$(date -u +%Y%m%d-%H%M%S).$$}
run_dir=$LHN_RUN_DIR

# gcc 12 destroys the temporaries of a conditional expression twice when they
# are arguments of a call that suspends, which aborts the class testbenches
# with "free(): invalid pointer", so the generated C++ is built with gcc 14.
# Loops of more than 32 iterations stay loops, which cuts the C++ of the
# top-level bench by a third.
verilator_flags=(--binary --timing --assert -Wall --x-assign unique --x-initial unique
  --unroll-count 32 -j 2 rtl/lint/lhn.vlt ${LHN_VERILATOR_EXTRA:-})

# With LHN_COVERAGE set, the benches are built for line, branch and cover
# property coverage in a tree of their own, and every run writes its data
# beside its log
[[ -n $coverage ]] && verilator_flags+=(--coverage-line --coverage-user dv/coverage.vlt)

# The benches whose tests run for minutes at -O0 get -O1 or -Og for their
# code run in every cycle, which runs several times faster than -O0. On the
# unit benches -Og compiles in about half the time of -O1 and runs a fifth
# slower, which their few tests do not pay back. The top-level bench keeps
# -O1, because at -Og its random tests took two to three times the CPU time.
# The short tests of the other benches do not pay back any optimization.
top_benches=${LHN_TOP_BENCHES:-tb_top}
top_level=${LHN_TOP_LEVEL:--O1}
optimized_benches=${LHN_OPTIMIZED_BENCHES:-tb_trkpipe tb_io_port tb_age_arb tb_fabric tb_tracker}
optimized_level=${LHN_OPTIMIZED_LEVEL:--Og}

# The C++ files of a bench are compiled one by one, because grouped files of
# design code compile slower at both levels. The bench of testbench classes
# alone is compiled in two groups instead, since its hundred small files took
# four times the CPU time one by one.
grouped_benches=${LHN_GROUPED_BENCHES:-tb_env_selftest}

# Every bench compiles the same Verilator run-time library, about 20 s of CPU
# time at -O1, so the compiles go through a cache of the tree where present.
# The cache takes each file's headers from the compiler's dependency output,
# so that a miss does not run the preprocessor first. LHN_CCACHE_DIR lets
# several work trees share one cache.
objcache=
if command -v ccache >/dev/null 2>&1; then
  objcache=ccache
  export CCACHE_DIR=${LHN_CCACHE_DIR:-$build_root/ccache} CCACHE_DEPEND=1
fi

fail_pattern='%Error|(^|[^[:alnum:]_])(Error|ERROR|FATAL|Fatal)([^[:alnum:]_]|$)|[Aa]ssertion fail'

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# Builds a Verilator bench once per run, under a lock, for every test that
# shares it. Verilator skips a bench whose sources and options have not
# changed, so a later run pays only for what changed. Sets build_dir, or
# build_error to the log of a failed build.
verilator_build() {
  local top=$1 file_list=$2 lock opt groups name mark
  name=$top.$(basename "$file_list" .f)
  build_dir=$build_root/verilator/$name
  mark=$run_dir/builds/$name
  build_error=
  mkdir -p "$build_dir" "$run_dir/builds"
  exec {lock}>"$build_dir.lock"
  flock "$lock"
  if [[ ! -f $mark.built && ! -f $mark.failed ]]; then
    opt=-O0
    [[ " $optimized_benches " == *" $top "* ]] && opt=$optimized_level
    [[ " $top_benches " == *" $top "* ]] && opt=$top_level
    groups=0
    [[ " $grouped_benches " == *" $top "* ]] && groups=2
    TIMEFORMAT='%U %S'
    if { time timeout "$compile_limit" verilator "${verilator_flags[@]}" --output-groups "$groups" -f "$file_list" \
      -MAKEFLAGS "CXX=g++-14 OBJCACHE=$objcache OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      --top-module "$top" -Mdir "$build_dir" -o "V$top" >"$mark.log" 2>&1 </dev/null; } 2>"$mark.time"; then
      touch "$mark.built"
    else
      touch "$mark.failed"
    fi
  fi
  flock -u "$lock"
  exec {lock}>&-
  [[ -f $mark.failed ]] && build_error=$mark.log
}

# -----------------------------------------------------------------------------
# One test in one simulator
# -----------------------------------------------------------------------------

# Arguments: result file, name, simulator, top, file list, seed, plusargs
run_job() {
  local result=$1 name=$2 sim=$3 top=$4 file_list=$5 seed=$6 start=$SECONDS log code verdict cpu
  local -a command plusargs
  shift 6

  # +sim2_cycles=N runs the test for N traffic cycles in the second simulator
  # in place of its +cycles, so that a long seed keeps its full length in
  # Verilator, where coverage is counted
  local sim2_cycles= plusarg
  for plusarg in "$@"; do
    [[ $plusarg == +sim2_cycles=* ]] && sim2_cycles=${plusarg#+sim2_cycles=}
  done
  for plusarg in "$@"; do
    if [[ $plusarg == +sim2_cycles=* ]]; then
      continue
    elif [[ $plusarg == +cycles=* && $sim != verilator && -n $sim2_cycles ]]; then
      plusargs+=(+cycles="$sim2_cycles")
    else
      plusargs+=("$plusarg")
    fi
  done
  set -- "${plusargs[@]}"
  log=$run_dir/$sim/$name.log
  mkdir -p "$run_dir/$sim"

  if [[ $sim == verilator ]]; then
    verilator_build "$top" "$file_list"
    if [[ -n $build_error ]]; then
      echo "BUILD-ERROR see $build_error" >"$result"
      return
    fi
    command=("$build_dir/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 "$@")
    rm -f "$log.dat"
    [[ -n $coverage ]] && command+=(+verilator+coverage+file+"$log.dat")
  else
    command=("$sim2_run" "$top" "$file_list" "$seed" "$@")
  fi

  # The CPU time is reported beside the wall-clock time, as tests share the cores
  TIMEFORMAT='%U %S'
  { time timeout "$run_limit" "${command[@]}" >"$log" 2>&1 </dev/null; } 2>"$log.time"
  code=$?
  cpu=$(awk '{ printf "%.0f", $1 + $2 }' "$log.time")

  # The wrapper of the second simulator exits with 3 when the sources do not build
  if [[ $code == 124 ]]; then
    verdict=TIMEOUT
  elif [[ $sim != verilator && $code == 3 ]]; then
    verdict=BUILD-ERROR
  elif [[ $code != 0 ]] || ! grep -q '^TEST PASSED' "$log" || grep -Eq "$fail_pattern" "$log"; then
    verdict=FAIL
  else
    verdict=PASS
  fi
  echo "$verdict $((SECONDS - start)) s, $cpu s CPU, $log" >"$result"
}

case ${1:-} in
  --build)
    verilator_build "$2" "$3"
    exit 0
    ;;
  --job)
    shift
    run_job "$@"
    exit 0
    ;;
esac

# -----------------------------------------------------------------------------
# Job list
# -----------------------------------------------------------------------------

if [[ $# -gt 0 ]]; then
  test_lists=("$@")
else
  mapfile -t test_lists < <(find dv -name tests.txt | sort)
fi

results=$run_dir/results
rm -rf "$results" "$run_dir/builds"
mkdir -p "$results"

# Each row is index, known flag, name, simulator, then the job's arguments
rows=()
index=0
for test_list in "${test_lists[@]}"; do
  if [[ ! -f $test_list ]]; then
    rows+=("$index 0 $test_list - missing test list")
    index=$((index + 1))
    continue
  fi

  while read -r -a fields; do
    [[ ${#fields[@]} -eq 0 || ${fields[0]} == \#* ]] && continue

    known=0
    if [[ ${fields[0]} == known ]]; then
      known=1
      fields=("${fields[@]:1}")
    fi
    name=${fields[0]:-}
    top=${fields[1]:-}
    file_list=${fields[2]:-}
    plusargs=("${fields[@]:3}")

    if [[ -n $selected && " $selected " != *" $name "* ]]; then
      continue
    fi

    # +sims=a,b limits a test to the named simulators
    seed=
    line_sims=$sims
    for plusarg in "${plusargs[@]}"; do
      [[ $plusarg == +seed=* ]] && seed=${plusarg#+seed=}
      if [[ $plusarg == +sims=* ]]; then
        line_sims=
        for sim in $sims; do
          [[ ",${plusarg#+sims=}," == *",$sim,"* ]] && line_sims+=" $sim"
        done
      fi
    done

    for sim in $line_sims; do
      problem=
      if [[ -z $top || -z $file_list ]]; then
        problem="bad line in $test_list"
      elif [[ ! -f $file_list ]]; then
        problem="missing file list $file_list"
      elif [[ ! $seed =~ ^[0-9]+$ ]]; then
        problem="no +seed=N in $test_list"
      elif [[ $sim != verilator && ( $sim != "$sim2_name" || -z $sim2_run ) ]]; then
        problem="unknown simulator"
      fi
      if [[ -n $problem ]]; then
        rows+=("$index $known ${name:-?} $sim $problem")
      else
        rows+=("$index $known $name $sim $top $file_list $seed ${plusargs[*]}")
        printf '%s\0' --job "$results/$index" "$name" "$sim" "$top" "$file_list" "$seed" "${plusargs[@]}" \
          >"$results/$index.args"
      fi
      index=$((index + 1))
    done
  done <"$test_list"
done

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# The Verilator builds go first, the bench with the most tests ahead because
# its build is the longest. The runs of the second simulator follow and then
# those of Verilator, each with the random tests ahead, so that no run waits
# for its build and the long runs do not end the queue.
queue=()
declare -A bench_tests bench_index
for row in "${rows[@]}"; do
  read -r index known name sim top file_list _ <<<"$row"
  [[ -f $results/$index.args && $sim == verilator ]] || continue
  bench_tests[$top $file_list]=$((${bench_tests[$top $file_list]:-0} + 1))
  if [[ -z ${bench_index[$top $file_list]:-} ]]; then
    bench_index[$top $file_list]=$index
    printf '%s\0' --build "$top" "$file_list" >"$results/build.$index.args"
  fi
done
for bench in "${!bench_index[@]}"; do
  echo "${bench_tests[$bench]} ${bench_index[$bench]}"
done | sort -k1,1nr -k2,2n >"$results/builds"
while read -r _ index; do
  queue+=("build.$index")
done <"$results/builds"
for group in "$sim2_name rand" "$sim2_name other" "verilator rand" "verilator other"; do
  for row in "${rows[@]}"; do
    read -r index known name sim _ <<<"$row"
    [[ -f $results/$index.args && $sim == "${group% *}" ]] || continue
    if [[ ($name == rand* && ${group#* } == rand) || ($name != rand* && ${group#* } == other) ]]; then
      queue+=("$index")
    fi
  done
done

if [[ ${#queue[@]} -gt 0 ]]; then
  printf '%s\n' "${queue[@]}" |
    xargs -P "$jobs" -I {} sh -c 'xargs -0 -a "$1" bash "$2"' _ "$results/{}.args" "$0"
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

passed=0
failed=0
known_passed=0
known_failed=0
for row in "${rows[@]}"; do
  read -r index known name sim rest <<<"$row"
  if [[ ! -f $results/$index.args ]]; then
    verdict=FAIL
    detail=$rest
  elif [[ -s $results/$index ]]; then
    read -r verdict detail <"$results/$index"
  else
    verdict=FAIL
    detail="no result"
  fi
  status=$verdict
  [[ $known == 1 ]] && status="known-$verdict"
  printf '%-17s %-28s %-10s %s\n' "$status" "$name" "$sim" "$detail"
  if [[ $known == 1 ]]; then
    if [[ $verdict == PASS ]]; then known_passed=$((known_passed + 1)); else known_failed=$((known_failed + 1)); fi
  else
    if [[ $verdict == PASS ]]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  fi
done

# CPU time of each Verilator build of this run
for time_file in "$run_dir"/builds/*.time; do
  [[ -f $time_file ]] || continue
  build_cpu="$(awk '{ printf "%.0f", $1 + $2 }' "$time_file") s CPU"
  [[ -f ${time_file%.time}.failed ]] && build_cpu="failed, see ${time_file%.time}.log"
  printf 'build %-38s %s\n' "$(basename "$time_file" .time)" "$build_cpu"
done
echo "run folder: $run_dir"

# The known-issue count comes first so that the last line is the count that gates CI
echo "known issues: $known_passed passed, $known_failed failed"
echo "$passed passed, $failed failed"

if [[ $failed -ne 0 || ${#rows[@]} -eq 0 ]]; then
  exit 1
fi
