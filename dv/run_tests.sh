#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run_tests.sh
# Compile and run test lists in each simulator
# -----------------------------------------------------------------------------

set -uo pipefail

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

# Wall-clock limits in seconds, for one compile and for one run
compile_limit=900
run_limit=600

sims=${LHN_SIMS:-verilator}
selected=${LHN_TESTS:-}
sim2_name=${LHN_SIM2_NAME:-}
sim2_run=${LHN_SIM2_RUN:-}
build_root=build/sim

# The generated C++ is compiled without optimization: the top-level build takes
# tens of minutes otherwise, and the tests are short
verilator_flags=(--binary --timing --assert -Wall --x-assign unique --x-initial unique
  -j 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" rtl/lint/lhn.vlt ${LHN_VERILATOR_EXTRA:-})

fail_pattern='%Error|(^|[^[:alnum:]_])(Error|ERROR|FATAL|Fatal)([^[:alnum:]_]|$)|[Aa]ssertion fail'

if [[ $# -gt 0 ]]; then
  test_lists=("$@")
else
  mapfile -t test_lists < <(find dv -name tests.txt | sort)
fi

declare -A verilator_build
passed=0
failed=0
known_passed=0
known_failed=0
ran=0

# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------

report() {
  local status=$1 name=$2 sim=$3 known=$4 detail=$5
  printf '%-12s %-28s %-10s %s\n' "$status" "$name" "$sim" "$detail"
  ran=$((ran + 1))
  if [[ $known == 1 ]]; then
    if [[ $status == PASS ]]; then known_passed=$((known_passed + 1)); else known_failed=$((known_failed + 1)); fi
  else
    if [[ $status == PASS ]]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  fi
}

# Sets verdict to PASS, FAIL or TIMEOUT from an exit code and a log
judge() {
  local code=$1 log=$2
  if [[ $code == 124 ]]; then
    verdict=TIMEOUT
  elif [[ $code != 0 ]] || ! grep -q '^TEST PASSED' "$log" || grep -Eq "$fail_pattern" "$log"; then
    verdict=FAIL
  else
    verdict=PASS
  fi
}

# One Verilator build per file list and top, shared by tests that differ in plusargs
verilator_compile() {
  local name=$1 top=$2 file_list=$3 key="$2 $3" dir
  if [[ -z ${verilator_build[$key]:-} ]]; then
    dir=$build_root/verilator/$name
    mkdir -p "$dir"
    if timeout "$compile_limit" verilator "${verilator_flags[@]}" -f "$file_list" \
      --top-module "$top" -Mdir "$dir" -o "V$top" >"$dir/compile.log" 2>&1 </dev/null; then
      verilator_build[$key]=$dir
    else
      verilator_build[$key]=error:$dir
    fi
  fi
  build_dir=${verilator_build[$key]}
}

run_verilator() {
  local name=$1 top=$2 file_list=$3 seed=$4 known=$5 start log code
  shift 5
  start=$SECONDS
  verilator_compile "$name" "$top" "$file_list"
  if [[ $build_dir == error:* ]]; then
    report BUILD-ERROR "$name" verilator "$known" "see ${build_dir#error:}/compile.log"
    return
  fi
  log=$build_root/verilator/$name.log
  timeout "$run_limit" "$build_dir/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    "$@" >"$log" 2>&1 </dev/null
  code=$?
  judge "$code" "$log"
  report "$verdict" "$name" verilator "$known" "$((SECONDS - start)) s, $log"
}

run_sim2() {
  local name=$1 top=$2 file_list=$3 seed=$4 known=$5 start dir log code
  shift 5
  start=$SECONDS
  if [[ -z $sim2_run ]]; then
    report FAIL "$name" "${sim2_name:-sim2}" "$known" "no second simulator command set"
    return
  fi
  dir=$build_root/$sim2_name
  mkdir -p "$dir"
  log=$dir/$name.log
  timeout "$run_limit" "$sim2_run" "$top" "$file_list" "$seed" "$@" >"$log" 2>&1 </dev/null
  code=$?
  judge "$code" "$log"
  report "$verdict" "$name" "$sim2_name" "$known" "$((SECONDS - start)) s, $log"
}

# -----------------------------------------------------------------------------
# Test lists
# -----------------------------------------------------------------------------

for test_list in "${test_lists[@]}"; do
  if [[ ! -f $test_list ]]; then
    echo "missing test list $test_list"
    failed=$((failed + 1))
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
      if [[ -z $top || -z $file_list ]]; then
        report FAIL "${name:-?}" "$sim" "$known" "bad line in $test_list"
      elif [[ ! -f $file_list ]]; then
        report FAIL "$name" "$sim" "$known" "missing file list $file_list"
      elif [[ ! $seed =~ ^[0-9]+$ ]]; then
        report FAIL "$name" "$sim" "$known" "no +seed=N in $test_list"
      elif [[ $sim == verilator ]]; then
        run_verilator "$name" "$top" "$file_list" "$seed" "$known" "${plusargs[@]}"
      elif [[ $sim == "$sim2_name" ]]; then
        run_sim2 "$name" "$top" "$file_list" "$seed" "$known" "${plusargs[@]}"
      else
        report FAIL "$name" "$sim" "$known" "unknown simulator"
      fi
    done
  done <"$test_list"
done

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# The known-issue count comes first so that the last line is the count that gates CI
echo "known issues: $known_passed passed, $known_failed failed"
echo "$passed passed, $failed failed"

if [[ $failed -ne 0 || $ran -eq 0 ]]; then
  exit 1
fi
