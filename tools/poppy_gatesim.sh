#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# poppy_gatesim.sh
# Top-level tests on the synthesized netlist from X
# -----------------------------------------------------------------------------

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

netlist=${NETLIST:-build/synth/lhn_top/lhn_top.v}
tests=${TESTS:-smoke_read smoke_writeback}
threads=${GATESIM_THREADS:-2}
time_limit=${GATESIM_TIME_LIMIT:-5400}
bench_list=dv/top/gate_tb.f
out=build/gatesim

cell_dir=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7/verilog/stdcell
cell_models=(
  "$cell_dir/asap7sc7p5t_AO_RVT_TT_201020.v"
  "$cell_dir/asap7sc7p5t_INVBUF_RVT_TT_201020.v"
  "$cell_dir/asap7sc7p5t_OA_RVT_TT_201020.v"
  "$cell_dir/asap7sc7p5t_SEQ_RVT_TT_220101.v"
  "$cell_dir/asap7sc7p5t_SIMPLE_RVT_TT_201020.v"
  "$cell_dir/empty.v"
)

fail_pattern='%Error|(^|[^[:alnum:]_])(Error|ERROR|FATAL|Fatal)([^[:alnum:]_]|$)|[Aa]ssertion fail'

fail() {
  echo "gatesim: FAILED, $*" >&2
  exit 1
}

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

command -v poppy >/dev/null || fail "poppy is not on PATH"
[[ -s $netlist ]] || fail "no netlist at $netlist, run make synth first"
for file in "${cell_models[@]}" "$bench_list" dv/top/tests.txt; do
  [[ -f $file ]] || fail "missing input $file"
done
mkdir -p "$out"

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

# The netlist runs without its cell delays, from unknown values in every flop
# and macro word, with the plusargs of the test's line in the top-level list
status=0
for test in $tests; do
  read -r _ _ _ plusargs < <(awk -v name="$test" '$1 == name { print; exit }' dv/top/tests.txt)
  [[ -n ${plusargs:-} ]] || fail "no line for $test in dv/top/tests.txt"
  seed=$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<<"$plusargs")
  log=$out/$test.log
  start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$time_limit" poppy sim --timescale 1ns/1ps -nospecify -f "$bench_list" \
    "${cell_models[@]}" "$netlist" --top tb_top --seed "${seed:-1}" --threads "$threads" \
    --build-threads "$threads" --cache "$out/cache" $plusargs >"$log" 2>&1
  code=$?
  elapsed=$((SECONDS - start))
  if [[ $code -eq 124 ]]; then
    verdict="FAIL (timed out after $time_limit s)"
  elif [[ $code -ne 0 ]] || ! grep -q '^TEST PASSED' "$log" || grep -Eq "$fail_pattern" "$log"; then
    verdict="FAIL (exit $code)"
  else
    verdict=PASS
  fi
  [[ $verdict == PASS ]] || status=1
  printf '%-6s %-20s %6d s  %s\n' "${verdict%% *}" "$test" "$elapsed" "$log"
  [[ $verdict == PASS ]] || echo "  $verdict" >&2
done

[[ $status -eq 0 ]] && echo "gatesim: passed" || echo "gatesim: FAILED"
exit $status
