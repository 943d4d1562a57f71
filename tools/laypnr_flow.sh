#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# laypnr_flow.sh
# Synthesis and layout of one unit in the flow scripts
# -----------------------------------------------------------------------------

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

top=${TOP:-}
time_limit=${PNR_TIME_LIMIT:-7200}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/pnr/$top
config=$root/syn/config.mk

fail() {
  echo "pnr $top: FAILED, $*" >&2
  [[ -d $work ]] && echo "FAILED, $*" >>"$work/summary.txt"
  exit 1
}

[[ -n $top ]] || { echo "pnr: name one unit, as in make pnr TOP=lhn_age_arb" >&2; exit 1; }
[[ -f $flow_home/Makefile ]] || fail "no flow scripts in $flow_home"
laypnr_exe=$(command -v laypnr) || fail "laypnr is not on PATH"
[[ -f $config ]] || fail "missing $config"

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

TOP=$top "$root/tools/gatesyn_synth.sh" || fail "synthesis failed"
netlist=$root/build/synth/$top/$top.v

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------

rm -rf "$work"
mkdir -p "$work"
results=$work/results/asap7/$top/base
logs=$work/logs/asap7/$top/base

# The netlist stands in for the flow's own synthesis, which -o keeps from running
mkdir -p "$results"
cp "$netlist" "$results/1_2_yosys.v"
cp "$root/syn/lhn.sdc" "$results/1_2_yosys.sdc"

flow_args=(
  -f "$flow_home/Makefile"
  DESIGN_CONFIG="$config"
  DESIGN_NAME="$top"
  WORK_HOME="$work"
  OPENROAD_EXE="$laypnr_exe"
  -o "$results/1_2_yosys.v"
  -o "$results/1_2_yosys.sdc"
)

echo "pnr $top: flow in $work"
start=$SECONDS
timeout "$time_limit" make "${flow_args[@]}" finish >"$work/flow.log" 2>&1
status=$?
elapsed=$((SECONDS - start))
[[ $status -eq 124 ]] && fail "timed out after $time_limit s, see $work/flow.log"
if [[ $status -ne 0 ]]; then
  tail -n 30 "$work/flow.log" >&2
  fail "the flow exited with $status, see $work/flow.log"
fi

# -----------------------------------------------------------------------------
# Sign-off figures
# -----------------------------------------------------------------------------

[[ -f $results/6_final.odb && -f $results/6_final.def ]] || fail "no final layout"
[[ -f $results/6_final.gds ]] || fail "no GDS"

# Router violations at the end of detailed routing
route_log=$logs/5_2_route.log
[[ -f $route_log ]] || fail "missing $route_log"
drc_count=$(sed -nE 's/.*Number of violations = ([0-9]+).*/\1/p' "$route_log" | tail -n 1)
[[ -n $drc_count ]] || fail "no violation count in $route_log"

# Timing at each corner on the extracted final layout, in the flow's environment
timing_log=$logs/signoff_timing.log
timeout 1800 make "${flow_args[@]}" RUN_SCRIPT="$root/syn/signoff_timing.tcl" \
  RUN_LOG_NAME_STEM=signoff_timing run >"$work/signoff.log" 2>&1 ||
  fail "sign-off timing did not run, see $work/signoff.log"
[[ -f $timing_log ]] || fail "missing $timing_log"

value() {
  sed -n "s/^signoff $1 //p" "$timing_log" | tail -n 1
}
unrouted=$(value unrouted)
for corner in WC BC; do
  for kind in setup_wns setup_tns hold_wns hold_tns; do
    name=${corner}_$kind
    printf -v "$name" '%s' "$(value "$corner $kind")"
    [[ -n ${!name} ]] || fail "no $corner $kind in $timing_log"
  done
done
[[ -n $unrouted ]] || fail "no routing check in $timing_log"

verdict=pass
[[ $drc_count -ne 0 || $unrouted -ne 0 ]] && verdict=FAIL
for name in WC_setup_wns WC_hold_wns BC_setup_wns BC_hold_wns; do
  awk -v s="${!name}" 'BEGIN { exit !(s + 0 < 0) }' && verdict=FAIL
done

{
  printf '%-24s %s\n' top "$top"
  printf '%-24s %s\n' 'router violations' "$drc_count"
  printf '%-24s %s\n' 'unrouted nets' "$unrouted"
  printf '%-24s %s\n' 'WC setup WNS/TNS (ps)' "$WC_setup_wns / $WC_setup_tns"
  printf '%-24s %s\n' 'WC hold WNS/TNS (ps)' "$WC_hold_wns / $WC_hold_tns"
  printf '%-24s %s\n' 'BC setup WNS/TNS (ps)' "$BC_setup_wns / $BC_setup_tns"
  printf '%-24s %s\n' 'BC hold WNS/TNS (ps)' "$BC_hold_wns / $BC_hold_tns"
  printf '%-24s %s\n' 'flow time (s)' "$elapsed"
  printf '%-24s %s\n' result "$verdict"
} >"$work/summary.txt"
cat "$work/summary.txt"

[[ $verdict == pass ]]
